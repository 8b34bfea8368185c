// Width negotiation engine

`include "olv_lpm_defs.vh"

// We run two independent roles here. The initiator moves this end's transmit
// width toward TARGET_WIDTH with a tagged WREQ, retries it on a response
// timeout, and sends the MARKER once the peer acknowledges. The responder
// answers the peer's WREQ for our receive width, wakes and checks the new
// lanes of an upshift, arms the receive path on the first WACK of a tag and
// disarms it again if the marker deadline expires.

module olv_lpm_width #(
    parameter HAS_X2 = 1
) (
    input wire clk,
    input wire rst_n,

    // registers
    input wire [ 1:0] cfg_target_width,
    input wire        cfg_target_write,
    input wire [11:0] cfg_resp_timeout,
    input wire [ 2:0] cfg_retry_count,
    input wire [15:0] cfg_upshift_timeout,
    input wire [15:0] cfg_marker_deadline,

    // link state and widths
    input wire [2:0] link_state,
    input wire       l1_eidle_due,
    input wire       train_start,
    input wire       train_done,
    input wire       peer_x2_cap,
    input wire [1:0] tx_width,
    input wire [1:0] rx_width,

    // receive events and lane status
    input wire                      rx_msg_valid,
    input wire [    `OLV_MSG_W-1:0] rx_msg,
    input wire [`OLV_NUM_LANES-1:0] phy_rx_lock,
    input wire [`OLV_NUM_LANES-1:0] rx_lane_train,

    // deskew of new lanes
    output reg        dsk_up_req,
    output wire [1:0] dsk_up_width,
    input  wire       dsk_done,
    input  wire       dsk_fit,

    // marker arming
    output reg        rx_arm,
    output wire [1:0] rx_arm_width,
    output wire [1:0] rx_arm_tag,
    output reg        rx_disarm,
    input  wire       rx_armed,
    input  wire       rx_marker_seen,

    // injector requests
    output reg                   marker_req,
    output wire [`OLV_MSG_W-1:0] marker_msg,
    input  wire                  marker_grant,
    output reg                   wresp_req,
    output wire [`OLV_MSG_W-1:0] wresp_msg,
    input  wire                  wresp_grant,
    output reg                   wreq_req,
    output wire [`OLV_MSG_W-1:0] wreq_msg,
    input  wire                  wreq_grant,

    // lanes and status
    output reg  [`OLV_NUM_LANES-1:0] width_tx_wake,
    output reg  [`OLV_NUM_LANES-1:0] width_rx_wake,
    output wire                      width_busy,
    output reg  [               3:0] width_result,
    output reg                       ev_width_done,
    output reg                       ev_width_fail,
    output reg                       ev_marker_deadline
);

  localparam NUM_LANES = `OLV_NUM_LANES;
  localparam MSG_W = `OLV_MSG_W;
  localparam TIMER_W = 17;
  localparam [7:0] TYPE_WREQ = `OLV_BT_WREQ;
  localparam [7:0] TYPE_MARKER = `OLV_BT_MARKER;
  localparam [7:0] TYPE_WACK = `OLV_BT_WACK;
  localparam [7:0] TYPE_WNAK = `OLV_BT_WNAK;

  // initiator states
  localparam [1:0] INI_IDLE = 2'd0;
  localparam [1:0] INI_REQUEST = 2'd1;
  localparam [1:0] INI_WAIT = 2'd2;
  localparam [1:0] INI_MARKER = 2'd3;

  // responder states
  localparam [1:0] RSP_NONE = 2'd0;
  localparam [1:0] RSP_LANES = 2'd1;
  localparam [1:0] RSP_DESKEW = 2'd2;
  localparam [1:0] RSP_STORED = 2'd3;

  // marker deadline states
  localparam [1:0] DL_OFF = 2'd0;
  localparam [1:0] DL_ARMING = 2'd1;
  localparam [1:0] DL_RUN = 2'd2;

  function [NUM_LANES-1:0] width_lanes;
    input [1:0] width;
    begin
      case (width)
        `OLV_WIDTH_X8: width_lanes = 8'hFF;
        `OLV_WIDTH_X4: width_lanes = 8'h0F;
        `OLV_WIDTH_X2: width_lanes = 8'h03;
        default:       width_lanes = 8'h00;
      endcase
    end
  endfunction

  function width_built;
    input [1:0] width;
    begin
      width_built = (width == `OLV_WIDTH_X8) || (width == `OLV_WIDTH_X4) ||
          ((width == `OLV_WIDTH_X2) && (HAS_X2 != 0));
    end
  endfunction

  // received messages
  wire [7:0] rx_type = rx_msg[`OLV_F_TYPE];
  wire [1:0] rx_msg_width = rx_msg[`OLV_F_WIDTH];
  wire [1:0] rx_msg_tag = rx_msg[`OLV_F_TAG];
  wire rx_wreq = rx_msg_valid && (rx_type == `OLV_BT_WREQ);
  wire rx_wack = rx_msg_valid && (rx_type == `OLV_BT_WACK);
  wire rx_wnak = rx_msg_valid && (rx_type == `OLV_BT_WNAK);
  wire unused_msg_bits = ^{rx_msg[MSG_W-1:15], rx_msg[`OLV_F_SLOT]};

  wire in_l0 = (link_state == `OLV_LINK_L0);
  wire link_usable = in_l0 || (link_state == `OLV_LINK_L1_ENTRY);
  wire link_gone = (link_state == `OLV_LINK_DISABLED) || (link_state == `OLV_LINK_DOWN);

  // initiator

  reg [1:0] ini_state_reg;
  reg [1:0] ini_state_next;
  reg [1:0] ini_tag_reg;
  reg [1:0] ini_width_reg;
  reg ini_upshift_reg;
  reg ini_sent_reg;
  reg [2:0] ini_retries_reg;
  reg [TIMER_W-1:0] ini_timer_reg;
  reg ini_blocked_reg;
  reg target_written_reg;

  wire ini_running = (ini_state_reg != INI_IDLE);
  wire target_built = width_built(cfg_target_width);
  wire target_ok = target_built && ((cfg_target_width != `OLV_WIDTH_X2) || peer_x2_cap);
  wire ini_want = (ini_state_reg == INI_IDLE) && in_l0 && !train_start && !train_done &&
      (cfg_target_width != tx_width) && !ini_blocked_reg;
  wire ini_start = ini_want && target_ok;
  wire ini_refuse = ini_want && !target_ok;

  // responses count only for the running tag
  wire               ini_listening = ini_sent_reg &&
      ((ini_state_reg == INI_REQUEST) || (ini_state_reg == INI_WAIT));
  wire ini_acked = ini_listening && rx_wack && (rx_msg_tag == ini_tag_reg);
  wire ini_nak = ini_listening && rx_wnak && (rx_msg_tag == ini_tag_reg);

  // response timer, longer by the lane wake-up on an upshift
  wire [TIMER_W-1:0] ini_limit = ini_upshift_reg ?
      ({1'b0, cfg_upshift_timeout} + {5'd0, cfg_resp_timeout}) : {5'd0, cfg_resp_timeout};
  wire ini_expired = (ini_state_reg == INI_WAIT) && (ini_timer_reg >= ini_limit);
  wire ini_retry = ini_expired && (ini_retries_reg < cfg_retry_count);
  wire ini_timeout = ini_expired && !ini_retry && !ini_acked;

  // endings
  wire ini_done = (ini_state_reg == INI_MARKER) && marker_grant;
  wire ini_abort = ini_running && !ini_done && (train_start || !link_usable);
  wire ini_fail = !ini_abort && (ini_nak || ini_timeout || ini_refuse);
  wire ini_end = ini_done || ini_abort || ini_fail;

  always @(*) begin
    ini_state_next = ini_state_reg;
    if (ini_end) begin
      ini_state_next = INI_IDLE;
    end else if (ini_start) begin
      ini_state_next = INI_REQUEST;
    end else if (ini_acked) begin
      ini_state_next = INI_MARKER;
    end else if ((ini_state_reg == INI_REQUEST) && wreq_grant) begin
      ini_state_next = INI_WAIT;
    end else if (ini_retry) begin
      ini_state_next = INI_REQUEST;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ini_state_reg      <= INI_IDLE;
      ini_tag_reg        <= 2'd0;
      ini_width_reg      <= `OLV_WIDTH_X8;
      ini_upshift_reg    <= 1'b0;
      ini_sent_reg       <= 1'b0;
      ini_retries_reg    <= 3'd0;
      ini_timer_reg      <= {TIMER_W{1'b0}};
      ini_blocked_reg    <= 1'b0;
      target_written_reg <= 1'b0;
      wreq_req           <= 1'b0;
      marker_req         <= 1'b0;
      width_tx_wake      <= {NUM_LANES{1'b0}};
    end else begin
      ini_state_reg <= ini_state_next;

      // new negotiation
      if (ini_start) begin
        ini_tag_reg     <= ini_tag_reg + 2'd1;
        ini_width_reg   <= cfg_target_width;
        ini_upshift_reg <= (cfg_target_width > tx_width);
        ini_sent_reg    <= 1'b0;
        ini_retries_reg <= 3'd0;
      end

      // request on the lanes, timer from here
      if ((ini_state_reg == INI_REQUEST) && wreq_grant) begin
        ini_sent_reg  <= 1'b1;
        ini_timer_reg <= {{(TIMER_W - 1) {1'b0}}, 1'b1};
        if (ini_upshift_reg && !ini_sent_reg) begin
          width_tx_wake <= width_lanes(ini_width_reg) & ~width_lanes(tx_width);
        end
      end else if ((ini_state_reg == INI_WAIT) && !ini_expired) begin
        ini_timer_reg <= ini_timer_reg + 1'b1;
      end

      if (ini_retry) begin
        ini_retries_reg <= ini_retries_reg + 3'd1;
      end

      // requests to the injector
      wreq_req   <= (ini_state_next == INI_REQUEST);
      marker_req <= (ini_state_next == INI_MARKER);

      if (ini_end) begin
        width_tx_wake <= {NUM_LANES{1'b0}};
      end

      // A failed target waits for a new write or a training. A write made
      // while the negotiation ran already asks for the next one.
      if (ini_refuse) begin
        ini_blocked_reg <= 1'b1;
      end else if (cfg_target_write || train_done) begin
        ini_blocked_reg <= 1'b0;
      end else if (ini_fail && !target_written_reg) begin
        ini_blocked_reg <= 1'b1;
      end

      if (ini_want) begin
        target_written_reg <= 1'b0;
      end else if (cfg_target_write) begin
        target_written_reg <= 1'b1;
      end
    end
  end

  assign wreq_msg   = {{(MSG_W - 15) {1'b0}}, ini_tag_reg, ini_width_reg, 3'd0, TYPE_WREQ};
  assign marker_msg = {{(MSG_W - 15) {1'b0}}, ini_tag_reg, ini_width_reg, 3'd0, TYPE_MARKER};

  // result and events
  always @(posedge clk) begin
    if (!rst_n) begin
      width_result  <= `OLV_WRES_NONE;
      ev_width_done <= 1'b0;
      ev_width_fail <= 1'b0;
    end else begin
      ev_width_done <= ini_done;
      ev_width_fail <= ini_abort || ini_fail;
      if (ini_done) begin
        width_result <= `OLV_WRES_DONE;
      end else if (ini_abort) begin
        width_result <= `OLV_WRES_ABORT;
      end else if (ini_refuse) begin
        width_result <= `OLV_WRES_REFUSED;
      end else if (ini_nak) begin
        width_result <= `OLV_WRES_NAK;
      end else if (ini_timeout) begin
        width_result <= `OLV_WRES_TIMEOUT;
      end
    end
  end

  // responder

  reg [1:0] rsp_state_reg;
  reg [1:0] rsp_tag_reg;
  reg [1:0] rsp_width_reg;
  reg rsp_ack_reg;
  reg [2:0] rsp_reason_reg;
  reg rsp_send_reg;
  reg rsp_armed_once_reg;
  reg [1:0] deadline_state_reg;
  reg [15:0] rsp_timer_reg;
  reg [NUM_LANES-1:0] lane_trained_reg;

  wire rsp_reset = train_start || link_gone;

  // incoming requests
  // a WREQ that reaches us once our EIDLE for L1 is due is ignored
  wire rsp_request = rx_wreq && link_usable && !l1_eidle_due && !rsp_reset;
  wire rsp_same_tag = (rsp_state_reg != RSP_NONE) && (rx_msg_tag == rsp_tag_reg);
  wire rsp_repeat = rsp_request && rsp_same_tag && (rsp_state_reg == RSP_STORED);
  wire rsp_new = rsp_request && !rsp_same_tag;
  wire rsp_unsupported = !width_built(rx_msg_width);
  wire rsp_upshift = (rx_msg_width > rx_width);

  // new lanes of an upshift
  wire [NUM_LANES-1:0] lanes_trained = lane_trained_reg | rx_lane_train;
  wire lanes_ready = &((phy_rx_lock & lane_trained_reg) | ~width_rx_wake);
  wire lanes_check = (rsp_state_reg == RSP_LANES) && lanes_ready;
  wire lanes_timeout = (rsp_state_reg == RSP_LANES) && !lanes_ready &&
      (rsp_timer_reg >= cfg_upshift_timeout);
  wire deskew_result = (rsp_state_reg == RSP_DESKEW) && dsk_done;

  // a decision loads a new response message
  reg rsp_decide;
  reg rsp_decide_ack;
  reg [2:0] rsp_decide_reason;

  always @(*) begin
    rsp_decide        = 1'b0;
    rsp_decide_ack    = 1'b0;
    rsp_decide_reason = `OLV_NAK_NONE;
    if (rsp_new) begin
      if (rsp_unsupported) begin
        rsp_decide        = 1'b1;
        rsp_decide_reason = `OLV_NAK_UNSUPPORTED;
      end else if (!rsp_upshift) begin
        rsp_decide     = 1'b1;
        rsp_decide_ack = 1'b1;
      end
    end else if (lanes_timeout) begin
      rsp_decide        = 1'b1;
      rsp_decide_reason = `OLV_NAK_LOCK;
    end else if (deskew_result) begin
      rsp_decide        = 1'b1;
      rsp_decide_ack    = dsk_fit;
      rsp_decide_reason = dsk_fit ? `OLV_NAK_NONE : `OLV_NAK_SKEW;
    end
  end

  // first WACK of a tag arms the receiver
  wire arm_now = wresp_grant && rsp_ack_reg && !rsp_armed_once_reg && !rsp_new;
  wire deadline_on = (deadline_state_reg != DL_OFF);
  wire deadline_expired = deadline_on && (rsp_timer_reg >= cfg_marker_deadline);
  wire deadline_cleared = (deadline_state_reg == DL_RUN) && (!rx_armed || rx_marker_seen);

  // the send flag drops for a cycle when the message changes under a
  // request that is still waiting, so the injector never sees it change
  wire rsp_send_next = !rsp_reset && !(rsp_new && !rsp_decide) &&
      (rsp_decide || rsp_repeat || (rsp_send_reg && !wresp_grant));
  wire rsp_swap = rsp_decide && wresp_req && !wresp_grant;

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_state_reg      <= RSP_NONE;
      rsp_tag_reg        <= 2'd0;
      rsp_width_reg      <= `OLV_WIDTH_X8;
      rsp_ack_reg        <= 1'b0;
      rsp_reason_reg     <= `OLV_NAK_NONE;
      rsp_send_reg       <= 1'b0;
      rsp_armed_once_reg <= 1'b0;
      deadline_state_reg <= DL_OFF;
      rsp_timer_reg      <= 16'd0;
      lane_trained_reg   <= {NUM_LANES{1'b0}};
      width_rx_wake      <= {NUM_LANES{1'b0}};
      wresp_req          <= 1'b0;
      dsk_up_req         <= 1'b0;
      rx_arm             <= 1'b0;
      rx_disarm          <= 1'b0;
      ev_marker_deadline <= 1'b0;
    end else begin
      rsp_send_reg <= rsp_send_next;
      wresp_req <= rsp_send_next && !rsp_swap;
      dsk_up_req <= lanes_check && !rsp_reset && !rsp_new;
      rx_arm <= arm_now;
      rx_disarm    <= (rsp_new && (rx_armed || rx_arm)) || (deadline_expired && !rsp_reset) ||
          (link_gone && rx_armed);
      ev_marker_deadline <= deadline_expired && !rsp_reset && !rsp_new;

      // A new lane counts a TRAIN only while it stays locked. A lane of the
      // downshift just before may still carry its old lock and TRAIN when it
      // is woken, and then relock at another latency on its way through P1.
      lane_trained_reg <= rsp_new ? {NUM_LANES{1'b0}} :
          (lanes_trained & width_rx_wake & phy_rx_lock);

      if (rsp_state_reg == RSP_LANES) begin
        rsp_timer_reg <= rsp_timer_reg + 16'd1;
      end else if (deadline_on && !deadline_expired) begin
        rsp_timer_reg <= rsp_timer_reg + 16'd1;
      end

      // stored tag and response
      if (rsp_reset) begin
        rsp_state_reg <= RSP_NONE;
      end else if (rsp_new) begin
        rsp_tag_reg   <= rx_msg_tag;
        rsp_width_reg <= rx_msg_width;
        rsp_state_reg <= rsp_decide ? RSP_STORED : RSP_LANES;
        rsp_timer_reg <= 16'd0;
      end else if (lanes_check) begin
        rsp_state_reg <= RSP_DESKEW;
      end else if (rsp_decide) begin
        rsp_state_reg <= RSP_STORED;
      end

      if (rsp_decide) begin
        rsp_ack_reg    <= rsp_decide_ack;
        rsp_reason_reg <= rsp_decide_reason;
      end

      // A new tag can arrive in the cycle that the old WACK is granted. The
      // new tag wins, so that its own first WACK arms the receiver.
      if (rsp_new) begin
        rsp_armed_once_reg <= 1'b0;
      end else if (wresp_grant && rsp_ack_reg) begin
        rsp_armed_once_reg <= 1'b1;
      end

      // marker deadline, shares the timer with the upshift wait
      if (rsp_reset || rsp_new || deadline_expired || deadline_cleared) begin
        deadline_state_reg <= DL_OFF;
      end else if (arm_now) begin
        deadline_state_reg <= DL_ARMING;
        rsp_timer_reg      <= 16'd0;
      end else if ((deadline_state_reg == DL_ARMING) && rx_armed) begin
        deadline_state_reg <= DL_RUN;
      end

      // new receive lanes
      if (rsp_reset) begin
        width_rx_wake <= {NUM_LANES{1'b0}};
      end else if (rsp_new) begin
        width_rx_wake <= (rsp_unsupported || !rsp_upshift) ?
            {NUM_LANES{1'b0}} : (width_lanes(rx_msg_width) & ~width_lanes(rx_width));
      end else if (deadline_expired || deadline_cleared || (rsp_decide && !rsp_decide_ack)) begin
        width_rx_wake <= {NUM_LANES{1'b0}};
      end
    end
  end

  assign wresp_msg = {
    {(MSG_W - 18) {1'b0}},
    rsp_reason_reg,
    rsp_tag_reg,
    rsp_width_reg,
    3'd0,
    (rsp_ack_reg ? TYPE_WACK : TYPE_WNAK)
  };

  assign dsk_up_width = rsp_width_reg;
  assign rx_arm_width = rsp_width_reg;
  assign rx_arm_tag = rsp_tag_reg;

  // A negotiation start or a WREQ taken in this cycle already counts as busy.
  // The L1 unit decides in the same cycle, and from our registered state
  // alone it would enter L1_ENTRY or accept an L1REQ as the negotiation starts.
  wire width_start = ini_start || rsp_request;

  assign width_busy = ini_running || width_start || (rsp_state_reg == RSP_LANES) ||
      (rsp_state_reg == RSP_DESKEW) || rsp_send_reg || deadline_on || rx_arm || rx_armed;

endmodule
