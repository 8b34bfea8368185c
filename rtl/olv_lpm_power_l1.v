// Olivares-LPM L1 entry handshake
//
// The requester quiesces its link layer, sends L1REQ and waits for L1ACK.
// The answering end quiesces its own link layer and answers L1ACK or L1NAK.
// Either end may give up before its commit point (L1ACK accepted, or its own
// L1ACK granted). After it the two ends swap EIDLE, run the guard period and
// take every lane to P1, and we report L1 once all of that is seen.

`include "olv_lpm_defs.vh"

module olv_lpm_power_l1 (
    input wire clk,
    input wire rst_n,

    // policy and commands
    input wire        cfg_l1_en,
    input wire        cfg_tie_break,
    input wire [15:0] cfg_l1_hs_timeout,
    input wire        cfg_wake_req,

    // link layer
    output reg  ll_quiesce_req,
    input  wire ll_quiesce_ack,
    input  wire s_tx_valid,

    // port state
    input wire [2:0] link_state,
    input wire       l1_start,
    input wire       width_busy,
    input wire       width_wake,
    input wire       tx_in_entry,
    input wire       guard_over,
    input wire       tx_all_p1,
    input wire       rx_lane0_eidle,

    // received messages
    input wire                  rx_msg_valid,
    input wire [`OLV_MSG_W-1:0] rx_msg,

    // link state changes, combinational
    output reg l1_enter,
    output reg l1_return,
    output reg l1_reach,
    output reg l1_fail,

    // lane control, combinational from the next state
    output wire l1_eidle_sent_next,
    output wire l1_lanes_down_next,
    output wire l1_rx_down_next,
    output wire l1_settle_next,

    // status
    output wire l1_busy,
    output wire l1_committed,
    output wire l1_eidle_due,
    output wire l1_wake,
    output wire l1_peer_eidle,
    output reg  l1_abandon,

    // PREQ messages, from the next state
    output wire                  l1_preq_next,
    output reg  [`OLV_MSG_W-1:0] l1_preq_msg_next,
    input  wire                  l1_preq_grant,

    // injector, PRESP source
    output reg                   presp_req,
    output reg  [`OLV_MSG_W-1:0] presp_msg,
    input  wire                  presp_grant
);

  localparam MSG_W = `OLV_MSG_W;

  localparam ST_IDLE = 4'd0;
  localparam ST_NAK_SEND = 4'd1;
  localparam ST_QUIESCE = 4'd2;
  localparam ST_SEND_REQ = 4'd3;
  localparam ST_WAIT_RESP = 4'd4;
  localparam ST_ANS_QUIESCE = 4'd5;
  localparam ST_ANS_SEND = 4'd6;
  localparam ST_ANS_WAIT = 4'd7;
  localparam ST_SEND_EIDLE = 4'd8;
  localparam ST_DOWN = 4'd9;
  localparam ST_IN_L1 = 4'd10;
  localparam ST_HOLD = 4'd11;
  localparam ST_SETTLE = 4'd12;

  reg [3:0] state_reg;
  reg [3:0] state_next;
  reg [15:0] timer_reg;
  reg restart_timer;
  reg [2:0] nak_reason_reg;
  reg [2:0] nak_reason_next;
  reg reack_reg;
  reg reack_next;
  reg peer_eidle_reg;
  reg lane0_idle_seen_reg;
  reg wake_pending_reg;
  reg wake_early_reg;
  reg abandon_next;

  wire timer_expired = (timer_reg >= cfg_l1_hs_timeout);
  wire link_in_l0 = (link_state == `OLV_LINK_L0);
  wire link_in_entry = (link_state == `OLV_LINK_L1_ENTRY);
  wire link_in_l1 = (link_state == `OLV_LINK_L1);

  // peer's messages
  wire rx_l1req = rx_msg_valid && (rx_msg[`OLV_F_TYPE] == `OLV_BT_L1REQ);
  wire rx_l1ack = rx_msg_valid && (rx_msg[`OLV_F_TYPE] == `OLV_BT_L1ACK);
  wire rx_l1nak = rx_msg_valid && (rx_msg[`OLV_F_TYPE] == `OLV_BT_L1NAK);
  wire rx_wreq = rx_msg_valid && (rx_msg[`OLV_F_TYPE] == `OLV_BT_WREQ);
  wire rx_eidle_l1 = rx_msg_valid && (rx_msg[`OLV_F_TYPE] == `OLV_BT_EIDLE) &&
                     rx_msg[`OLV_F_EIDLE_L1];
  wire peer_tie = rx_msg[`OLV_F_TIE];
  wire unused_msg_bits = ^{rx_msg[MSG_W-1:17], rx_msg[15:12], rx_msg[10:8]};

  // CMD.WAKE is a one-cycle pulse, and a branch taken ahead of the withdrawal
  // in its cycle would lose it, so before the commit point we keep it until
  // the entry is abandoned.
  function before_commit(input [3:0] state);
    before_commit = (state == ST_QUIESCE) || (state == ST_SEND_REQ) || (state == ST_WAIT_RESP) ||
        (state == ST_ANS_QUIESCE) || (state == ST_ANS_SEND);
  endfunction
  wire pre_commit = before_commit(state_reg);
  wire pre_commit_next = before_commit(state_next);
  wire wake_early = cfg_wake_req || wake_early_reg;

  // the link layer takes its acknowledgement back, sends, or software wakes
  wire withdraw = !ll_quiesce_ack || s_tx_valid || wake_early;

  // L1REQ is refused for a disabled L1 or width activity
  wire refuse = !cfg_l1_en || width_busy || width_wake;
  wire [2:0] refuse_reason = !cfg_l1_en ? `OLV_L1NAK_DISABLED : `OLV_L1NAK_WIDTH;

  always @(*) begin
    state_next = state_reg;
    restart_timer = 1'b0;
    nak_reason_next = nak_reason_reg;
    reack_next = reack_reg;
    abandon_next = 1'b0;
    l1_enter = 1'b0;
    l1_return = 1'b0;
    l1_reach = 1'b0;
    l1_fail = 1'b0;

    case (state_reg)
      ST_IDLE: begin
        restart_timer = 1'b1;
        if (link_in_l0 && rx_l1req) begin
          if (refuse) begin
            state_next = ST_NAK_SEND;
            nak_reason_next = refuse_reason;
          end else begin
            state_next = ST_ANS_QUIESCE;
            l1_enter   = 1'b1;
          end
        end else if (link_in_l0 && l1_start) begin
          state_next = ST_QUIESCE;
          l1_enter   = 1'b1;
        end
      end

      ST_NAK_SEND: begin
        if (presp_grant || !link_in_l0) begin
          state_next = ST_IDLE;
        end
      end

      // an L1REQ before our own is answered, as we are quiescing anyway
      ST_QUIESCE: begin
        if (rx_l1req) begin
          restart_timer = 1'b1;
          if (refuse) begin
            state_next = ST_NAK_SEND;
            nak_reason_next = refuse_reason;
            l1_return = 1'b1;
            abandon_next = 1'b1;
          end else begin
            state_next = ST_ANS_QUIESCE;
          end
        end else if (rx_wreq || s_tx_valid || wake_early || timer_expired) begin
          state_next   = ST_IDLE;
          l1_return    = 1'b1;
          abandon_next = 1'b1;
        end else if (ll_quiesce_ack) begin
          state_next = ST_SEND_REQ;
          restart_timer = 1'b1;
        end
      end

      // a block received in the cycle our L1REQ is granted is taken as in
      // ST_WAIT_RESP, so an L1REQ has crossed ours and a WREQ ends the entry
      ST_SEND_REQ: begin
        if (l1_preq_grant) begin
          state_next = ST_WAIT_RESP;
          restart_timer = 1'b1;
          if (rx_l1req && cfg_tie_break == peer_tie) begin
            state_next = ST_NAK_SEND;
            nak_reason_next = `OLV_L1NAK_STATE;
            l1_return = 1'b1;
            abandon_next = 1'b1;
          end else if (rx_l1req && !cfg_tie_break) begin
            state_next = ST_ANS_SEND;
          end else if (rx_wreq) begin
            state_next   = ST_IDLE;
            l1_return    = 1'b1;
            abandon_next = 1'b1;
          end
        end else if (rx_l1req) begin
          if (refuse) begin
            state_next = ST_NAK_SEND;
            nak_reason_next = refuse_reason;
            l1_return = 1'b1;
            abandon_next = 1'b1;
          end else begin
            state_next = ST_ANS_SEND;
          end
        end else if (rx_wreq || withdraw || timer_expired) begin
          state_next   = ST_IDLE;
          l1_return    = 1'b1;
          abandon_next = 1'b1;
        end
      end

      // crossed requests: tie-break 1 keeps its own request
      // a withdrawal in the cycle L1ACK arrives still counts, so that L1 is
      // never committed with the acknowledgement down
      ST_WAIT_RESP: begin
        if (rx_l1ack && !withdraw) begin
          state_next = ST_SEND_EIDLE;
        end else if (rx_l1req && cfg_tie_break == peer_tie) begin
          state_next = ST_NAK_SEND;
          nak_reason_next = `OLV_L1NAK_STATE;
          l1_return = 1'b1;
          abandon_next = 1'b1;
        end else if (rx_l1req && !cfg_tie_break) begin
          state_next = ST_ANS_SEND;
        end else if (rx_l1nak || rx_wreq || withdraw || timer_expired) begin
          state_next   = ST_IDLE;
          l1_return    = 1'b1;
          abandon_next = 1'b1;
        end
      end

      ST_ANS_QUIESCE: begin
        if (rx_wreq) begin
          state_next   = ST_IDLE;
          l1_return    = 1'b1;
          abandon_next = 1'b1;
        end else if (s_tx_valid || wake_early || timer_expired) begin
          state_next = ST_NAK_SEND;
          nak_reason_next = `OLV_L1NAK_QUIESCE;
          l1_return = 1'b1;
          abandon_next = 1'b1;
        end else if (ll_quiesce_ack) begin
          state_next = ST_ANS_SEND;
        end
      end

      // the answer is L1ACK; its grant is our commit point
      // A withdrawal in the grant cycle drops the entry although L1ACK is on
      // the lanes. The requester then enters training when its wait for our
      // EIDLE times out. A WREQ in the grant cycle drops it too, as it would
      // in ST_ANS_WAIT, because the requester has already withdrawn.
      ST_ANS_SEND: begin
        if (presp_grant && !withdraw && !rx_wreq) begin
          state_next = ST_ANS_WAIT;
          restart_timer = 1'b1;
          reack_next = 1'b0;
        end else if (presp_grant) begin
          state_next   = ST_IDLE;
          l1_return    = 1'b1;
          abandon_next = 1'b1;
        end else if (rx_wreq) begin
          state_next   = ST_IDLE;
          l1_return    = 1'b1;
          abandon_next = 1'b1;
        end else if (withdraw) begin
          state_next = ST_NAK_SEND;
          nak_reason_next = `OLV_L1NAK_QUIESCE;
          l1_return = 1'b1;
          abandon_next = 1'b1;
        end
      end

      // committed answerer, waiting for the requester's EIDLE; a WREQ here
      // means that the requester has withdrawn
      ST_ANS_WAIT: begin
        if (presp_grant) begin
          reack_next = 1'b0;
        end
        if (rx_eidle_l1) begin
          state_next = ST_SEND_EIDLE;
        end else if (rx_wreq || timer_expired) begin
          state_next   = ST_IDLE;
          l1_return    = 1'b1;
          abandon_next = 1'b1;
        end else if (rx_l1req) begin
          reack_next = 1'b1;
        end
      end

      ST_SEND_EIDLE: begin
        if (l1_preq_grant) begin
          state_next = ST_DOWN;
          restart_timer = 1'b1;
        end
      end

      // one handshake timeout from our EIDLE for the peer's EIDLE and P1
      ST_DOWN: begin
        if (guard_over && peer_eidle_reg && tx_all_p1) begin
          state_next = ST_IN_L1;
          l1_reach   = 1'b1;
        end else if (timer_expired) begin
          state_next = ST_SETTLE;
          restart_timer = 1'b1;
          l1_fail = 1'b1;
        end
      end

      // training waits until the lanes are down, within one timeout
      ST_SETTLE: begin
        if ((guard_over && tx_all_p1) || timer_expired) begin
          state_next = ST_HOLD;
        end
      end

      ST_IN_L1: begin
        if (!link_in_l1) begin
          state_next = ST_HOLD;
        end
      end

      default: begin
        if (link_in_l0 || link_state == `OLV_LINK_DISABLED) begin
          state_next = ST_IDLE;
        end
      end
    endcase

    // training or disable from outside, which only the power controller sees
    if ((state_reg == ST_QUIESCE || state_reg == ST_SEND_REQ || state_reg == ST_WAIT_RESP ||
         state_reg == ST_ANS_QUIESCE || state_reg == ST_ANS_SEND) && !link_in_entry) begin
      state_next = ST_IDLE;
      abandon_next = 1'b1;
      l1_return = 1'b0;
    end
    if ((state_reg == ST_ANS_WAIT || state_reg == ST_SEND_EIDLE || state_reg == ST_DOWN) &&
        !link_in_entry) begin
      state_next = ST_HOLD;
      if (state_reg == ST_DOWN || (state_reg == ST_SEND_EIDLE && l1_preq_grant)) begin
        state_next = ST_SETTLE;
        restart_timer = 1'b1;
      end
      l1_return = 1'b0;
      l1_reach  = 1'b0;
      l1_fail   = 1'b0;
    end
    if (link_state == `OLV_LINK_DISABLED && state_reg != ST_IDLE) begin
      state_next = ST_IDLE;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      timer_reg <= 16'd0;
      nak_reason_reg <= 3'd0;
      reack_reg <= 1'b0;
      l1_abandon <= 1'b0;
      wake_early_reg <= 1'b0;
    end else begin
      state_reg <= state_next;
      wake_early_reg <= pre_commit_next && (wake_early_reg || (pre_commit && cfg_wake_req));
      nak_reason_reg <= nak_reason_next;
      reack_reg <= reack_next;
      l1_abandon <= abandon_next;

      if (restart_timer) begin
        timer_reg <= 16'd0;
      end else if (timer_reg != 16'hFFFF) begin
        timer_reg <= timer_reg + 16'd1;
      end
    end
  end

  // peer's EIDLE, lane 0 idle since then, and a wake kept for L1
  wire committed = (state_reg == ST_ANS_WAIT) || (state_reg == ST_SEND_EIDLE) ||
                   (state_reg == ST_DOWN);

  wire peer_eidle_next = peer_eidle_reg || (committed && link_in_entry && rx_eidle_l1);

  always @(posedge clk) begin
    if (!rst_n) begin
      peer_eidle_reg <= 1'b0;
      lane0_idle_seen_reg <= 1'b0;
      wake_pending_reg <= 1'b0;
    end else if (state_next == ST_IDLE || state_next == ST_HOLD || state_next == ST_SETTLE) begin
      peer_eidle_reg <= 1'b0;
      lane0_idle_seen_reg <= 1'b0;
      wake_pending_reg <= 1'b0;
    end else begin
      peer_eidle_reg <= peer_eidle_next;
      if (peer_eidle_reg && rx_lane0_eidle) begin
        lane0_idle_seen_reg <= 1'b1;
      end
      if (committed && cfg_wake_req) begin
        wake_pending_reg <= 1'b1;
      end
    end
  end

  // responses
  // A response whose message changes drops its request for one cycle, so the
  // message never changes under a pending request.
  wire ack_next = (state_next == ST_ANS_SEND) || ((state_next == ST_ANS_WAIT) && reack_next);
  wire nak_next = (state_next == ST_NAK_SEND);
  wire ack_now = (state_reg == ST_ANS_SEND) || ((state_reg == ST_ANS_WAIT) && reack_reg);
  wire nak_now = (state_reg == ST_NAK_SEND);
  wire changes = (ack_now && nak_next) || (nak_now && ack_next);

  always @(posedge clk) begin
    if (!rst_n) begin
      presp_req <= 1'b0;
      presp_msg <= {MSG_W{1'b0}};
    end else begin
      presp_req <= (ack_next || nak_next) && !changes && !tx_in_entry;
      if (ack_next) begin
        presp_msg <= {{(MSG_W - 8) {1'b0}}, `OLV_BT_L1ACK};
      end else if (nak_next) begin
        presp_msg <= {{(MSG_W - 18) {1'b0}}, nak_reason_next, 7'd0, `OLV_BT_L1NAK};
      end
    end
  end

  // ll_quiesce_req stays up from the commit point until the link is in L0
  always @(posedge clk) begin
    if (!rst_n) begin
      ll_quiesce_req <= 1'b0;
    end else begin
      ll_quiesce_req <= (state_next != ST_IDLE) && (state_next != ST_NAK_SEND) &&
                        (link_state != `OLV_LINK_DISABLED);
    end
  end

  // PREQ messages
  assign l1_preq_next = (state_next == ST_SEND_REQ) || (state_next == ST_SEND_EIDLE);

  always @(*) begin
    l1_preq_msg_next = {MSG_W{1'b0}};
    if (state_next == ST_SEND_EIDLE) begin
      l1_preq_msg_next[`OLV_F_TYPE] = `OLV_BT_EIDLE;
      l1_preq_msg_next[`OLV_F_EIDLE_L1] = 1'b1;
    end else begin
      l1_preq_msg_next[`OLV_F_TYPE] = `OLV_BT_L1REQ;
      l1_preq_msg_next[`OLV_F_TIE]  = cfg_tie_break;
    end
  end

  // status
  assign l1_busy = (state_reg != ST_IDLE);
  assign l1_committed = committed;
  assign l1_eidle_due = (state_reg == ST_SEND_EIDLE) || (state_reg == ST_DOWN);
  assign l1_wake = wake_pending_reg || (lane0_idle_seen_reg && !rx_lane0_eidle);
  assign l1_peer_eidle = peer_eidle_reg;
  assign l1_eidle_sent_next = (state_next == ST_DOWN) || (state_next == ST_IN_L1);
  assign l1_lanes_down_next = ((state_reg == ST_DOWN) && (state_next == ST_DOWN) && guard_over) ||
                              (state_next == ST_IN_L1);

  // Receive lanes sleep once the peer's EIDLE is in, as they would lose lock
  // under checks that are still on before it.
  assign l1_rx_down_next = (peer_eidle_next && (state_next == ST_ANS_WAIT ||
                                                state_next == ST_SEND_EIDLE ||
                                                state_next == ST_DOWN)) ||
                           (state_next == ST_IN_L1);
  assign l1_settle_next = (state_next == ST_SETTLE);

endmodule
