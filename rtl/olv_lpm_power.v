// Olivares-LPM power-state controller
//
// We hold the link state and drive every PHY power request from it, the two
// widths, the lanes that the width engine wakes and the guard period of lanes
// leaving use. Within L0 the transmitter runs its own L0s entry and exit and
// the receiver follows the peer's L0s. The L1 handshake and the way down to
// L1 run in olv_lpm_power_l1, which tells us when to change the link state.

`include "olv_lpm_defs.vh"

module olv_lpm_power #(
    parameter HAS_L0S = 1
) (
    input wire clk,
    input wire rst_n,

    // policy and commands
    input wire        cfg_enable,
    input wire        cfg_l0s_en,
    input wire        cfg_l1_en,
    input wire        cfg_tie_break,
    input wire        cfg_retrain_req,
    input wire        cfg_wake_req,
    input wire [ 7:0] cfg_fts_count,
    input wire [15:0] cfg_l1_hs_timeout,

    // link layer
    output wire ll_quiesce_req,
    input  wire ll_quiesce_ack,
    input  wire ll_retrain_req,
    input  wire s_tx_valid,

    // PHY power
    input  wire [2*`OLV_NUM_LANES-1:0] phy_tx_pstate,
    input  wire [2*`OLV_NUM_LANES-1:0] phy_rx_pstate,
    input  wire [  `OLV_NUM_LANES-1:0] phy_rx_eidle,
    output reg  [2*`OLV_NUM_LANES-1:0] phy_tx_pstate_req,
    output reg  [2*`OLV_NUM_LANES-1:0] phy_rx_pstate_req,

    // link state
    output wire [2:0] link_state,
    output wire [1:0] tx_l0s_state,
    output wire       rx_l0s,
    output wire       l1_eidle_due,

    // training
    output reg  train_start,
    input  wire train_busy,
    input  wire train_done,
    input  wire train_fail,
    input  wire peer_l0s_cap,

    // transmit
    input  wire [               1:0] tx_width,
    input  wire [               1:0] rx_width,
    input  wire                      tx_flit_busy,
    input  wire                      tx_req_pending,
    output reg                       tx_flit_en,
    output reg                       tx_ctrl_en,
    output reg  [`OLV_NUM_LANES-1:0] tx_lane_on,

    // injector, power sources
    output reg                   preq_req,
    output reg  [`OLV_MSG_W-1:0] preq_msg,
    input  wire                  preq_grant,
    output wire                  presp_req,
    output wire [`OLV_MSG_W-1:0] presp_msg,
    input  wire                  presp_grant,

    // width engine
    input wire [`OLV_NUM_LANES-1:0] width_tx_wake,
    input wire [`OLV_NUM_LANES-1:0] width_rx_wake,
    input wire                      width_busy,

    // receive path
    input  wire                  rx_msg_valid,
    input  wire [`OLV_MSG_W-1:0] rx_msg,
    input  wire                  rx_fault,
    input  wire                  rx_peer_train,
    input  wire                  rx_exit_done,
    output reg                   rx_check_en,
    output wire                  rx_peer_idle,

    // timers
    input  wire act_tx_l0s_expire,
    input  wire act_l1_expire,
    input  wire act_tx_exit_expire,
    input  wire act_rx_exit_expire,
    output reg  tx_tmr_exit_run,
    output reg  rx_tmr_exit_run,

    // events
    output reg  ev_link_up,
    output reg  ev_link_down,
    output reg  ev_retrain,
    output reg  ev_l1_enter,
    output reg  ev_l1_exit,
    output wire ev_l1_abandon
);

  localparam NUM_LANES = `OLV_NUM_LANES;
  localparam MSG_W = `OLV_MSG_W;
  localparam [3:0] GUARD_LOAD = `OLV_GUARD_CYCLES - 4'd1;

  // lanes of a width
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

  // state
  reg [2:0] link_state_reg;
  reg [2:0] link_state_next;
  reg [1:0] tx_l0s_reg;
  reg [1:0] tx_l0s_next;
  reg tx_phase_reg;
  reg tx_phase_next;
  reg [7:0] fts_sent_reg;
  reg [7:0] fts_sent_next;
  reg rx_l0s_reg;
  reg rx_l0s_next;
  reg start_next;
  reg train_check_reg;
  reg train_check_next;
  reg down_lane0_idle_reg;
  reg ll_retrain_prev_reg;
  reg retrain_kept_reg;
  reg [NUM_LANES-1:0] in_use_reg;
  reg [NUM_LANES-1:0] in_use_next;
  reg [NUM_LANES-1:0] in_use_prev_reg;
  reg [NUM_LANES-1:0] guard_lanes_reg;
  reg [NUM_LANES-1:0] guard_lanes_next;
  reg [3:0] guard_count_reg;
  reg [3:0] guard_count_next;

  wire [NUM_LANES-1:0] tx_active = width_lanes(tx_width);
  wire [NUM_LANES-1:0] rx_active = width_lanes(rx_width);
  wire link_in_l0 = (link_state_reg == `OLV_LINK_L0);
  wire link_in_entry = (link_state_reg == `OLV_LINK_L1_ENTRY);
  wire link_next_up = (link_state_next == `OLV_LINK_L0) || (link_state_next == `OLV_LINK_L1_ENTRY);

  // L1 handshake
  wire l1_enter;
  wire l1_return;
  wire l1_reach;
  wire l1_fail;
  wire l1_eidle_sent_next;
  wire l1_lanes_down_next;
  wire l1_rx_down_next;
  wire l1_settle_next;
  wire l1_busy;
  wire l1_committed;
  wire l1_wake;
  wire l1_peer_eidle;
  wire l1_preq_next;
  wire [MSG_W-1:0] l1_preq_msg_next;
  wire l1_preq_grant;
  wire tx_all_p1;
  wire settle_next;

  // lane 0 and link-layer request edges
  wire ll_retrain_rise = ll_retrain_req && !ll_retrain_prev_reg;
  wire lane0_idle = phy_rx_eidle[0];
  wire unused_inputs = ^{
    train_busy, phy_rx_pstate, phy_rx_eidle[NUM_LANES-1:1], rx_msg[`OLV_MSG_W-1:12], rx_msg[10:8]
  };

  wire rx_eidle = rx_msg_valid && (rx_msg[`OLV_F_TYPE] == `OLV_BT_EIDLE);
  wire rx_eidle_l0s = rx_eidle && !rx_msg[`OLV_F_EIDLE_L1] && (HAS_L0S != 0);
  wire rx_eidle_l1 = rx_eidle && rx_msg[`OLV_F_EIDLE_L1];

  // training causes
  wire tx_exit_fail = tx_tmr_exit_run && act_tx_exit_expire;
  wire rx_exit_fail = rx_tmr_exit_run && act_rx_exit_expire;
  wire fault_in_l0 = rx_fault || rx_peer_train || tx_exit_fail || rx_exit_fail;

  // A retraining requested in L1_ENTRY after the commit point is kept and
  // acts once the port is in L1, or back in L0.
  wire retrain_req = cfg_retrain_req || ll_retrain_rise;
  wire retrain_now = retrain_req || retrain_kept_reg;
  wire retrain_in_l0 = fault_in_l0 || retrain_now;
  wire retrain_in_entry = fault_in_l0 || l1_fail || (retrain_req && !l1_committed);
  wire wake_in_l1 = s_tx_valid || cfg_wake_req || retrain_now || l1_wake;
  wire wake_in_down = retrain_req || (down_lane0_idle_reg && !lane0_idle);

  // A requested training keeps the receiver delivering at its old width, once
  // it has followed any L0s exit of the peer, until the peer's first TRAIN. A
  // failed transmit exit is treated the same, because the peer may still send.
  wire check_on_entry = (rx_check_en || rx_l0s_reg) && !rx_fault && !rx_peer_train &&
                        !rx_exit_fail && (retrain_now || tx_exit_fail);

  // guard period is over after this cycle unless new lanes leave use
  // A lane stays on for a cycle after it leaves use and the guard counts from
  // the next, so GUARD_CYCLES IDLE slots follow an EIDLE and one more a MARKER.
  wire [NUM_LANES-1:0] leaving = in_use_prev_reg & ~in_use_reg;
  wire guard_over = (guard_count_reg <= 4'd1) && !(|leaving);

  // L0s entry needs the whole port quiet, and an L1 timer expiring in the
  // same cycle goes first
  wire l1_start = act_l1_expire && cfg_l1_en && !width_busy && !(|width_tx_wake) &&
                  !(|width_rx_wake) && !s_tx_valid && !tx_req_pending && !tx_flit_busy;
  wire l0s_start = (HAS_L0S != 0) && link_in_l0 && act_tx_l0s_expire && cfg_l0s_en &&
                   peer_l0s_cap && !s_tx_valid && !tx_req_pending && !tx_flit_busy &&
                   !width_busy && !(|width_tx_wake) && !l1_busy && !l1_start && !preq_req;
  wire l0s_exit_start = s_tx_valid || tx_req_pending || link_in_entry;

  reg [NUM_LANES-1:0] tx_lane_p0;
  reg [NUM_LANES-1:0] tx_lane_p1;
  integer lane_index;

  always @(*) begin
    for (lane_index = 0; lane_index < NUM_LANES; lane_index = lane_index + 1) begin
      tx_lane_p0[lane_index] = (phy_tx_pstate[2*lane_index+:2] == `OLV_PS_P0);
      tx_lane_p1[lane_index] = (phy_tx_pstate[2*lane_index+:2] == `OLV_PS_P1);
    end
  end

  wire tx_all_p0 = ((tx_lane_p0 & tx_active) == tx_active);
  assign tx_all_p1 = &tx_lane_p1;

  // link state
  always @(*) begin
    link_state_next = link_state_reg;
    start_next = 1'b0;

    case (link_state_reg)
      `OLV_LINK_DISABLED: begin
        link_state_next = `OLV_LINK_TRAINING;
        start_next = 1'b1;
      end

      `OLV_LINK_TRAINING: begin
        if (train_done) begin
          link_state_next = `OLV_LINK_L0;
        end else if (train_fail) begin
          link_state_next = `OLV_LINK_DOWN;
        end
      end

      `OLV_LINK_L0: begin
        if (retrain_in_l0) begin
          link_state_next = `OLV_LINK_TRAINING;
          start_next = 1'b1;
        end else if (l1_enter) begin
          link_state_next = `OLV_LINK_L1_ENTRY;
        end
      end

      `OLV_LINK_L1_ENTRY: begin
        if (retrain_in_entry) begin
          link_state_next = `OLV_LINK_TRAINING;
          start_next = 1'b1;
        end else if (l1_reach) begin
          link_state_next = `OLV_LINK_L1;
        end else if (l1_return) begin
          link_state_next = `OLV_LINK_L0;
        end
      end

      `OLV_LINK_L1: begin
        if (wake_in_l1) begin
          link_state_next = `OLV_LINK_TRAINING;
          start_next = 1'b1;
        end
      end

      `OLV_LINK_DOWN: begin
        if (wake_in_down) begin
          link_state_next = `OLV_LINK_TRAINING;
          start_next = 1'b1;
        end
      end

      default: begin
        link_state_next = `OLV_LINK_DISABLED;
      end
    endcase

    if (!cfg_enable) begin
      link_state_next = `OLV_LINK_DISABLED;
      start_next = 1'b0;
    end
  end

  // receiver checks in a requested training
  always @(*) begin
    train_check_next = train_check_reg;
    if (start_next) begin
      train_check_next = check_on_entry;
    end else if (rx_peer_train || rx_fault || rx_exit_fail) begin
      train_check_next = 1'b0;
    end
    if (link_state_next != `OLV_LINK_TRAINING) begin
      train_check_next = 1'b0;
    end
  end

  // transmit L0s
  // ENTRY runs in two phases, EIDLE waiting for its grant and then the guard.
  // EXIT waits for P0 on every active lane, then sends the FTS blocks. An
  // exit also runs in L1_ENTRY, so that L1REQ and EIDLE can go out.
  always @(*) begin
    tx_l0s_next   = tx_l0s_reg;
    tx_phase_next = tx_phase_reg;
    fts_sent_next = fts_sent_reg;

    case (tx_l0s_reg)
      `OLV_TXS_L0: begin
        if (l0s_start && link_state_next == `OLV_LINK_L0) begin
          tx_l0s_next   = `OLV_TXS_ENTRY;
          tx_phase_next = 1'b0;
        end
      end

      `OLV_TXS_ENTRY: begin
        if (!tx_phase_reg) begin
          tx_phase_next = preq_grant;
        end else if (guard_over) begin
          tx_l0s_next = `OLV_TXS_L0S;
        end
      end

      `OLV_TXS_L0S: begin
        if (l0s_exit_start) begin
          tx_l0s_next   = `OLV_TXS_EXIT;
          tx_phase_next = 1'b0;
        end
      end

      default: begin
        if (!tx_phase_reg) begin
          fts_sent_next = 8'd0;
          if (tx_all_p0) begin
            if (cfg_fts_count == 8'd0) begin
              tx_l0s_next = `OLV_TXS_L0;
            end else begin
              tx_phase_next = 1'b1;
            end
          end
        end else begin
          if (preq_grant) begin
            fts_sent_next = fts_sent_reg + 8'd1;
          end
          if (fts_sent_next >= cfg_fts_count) begin
            tx_l0s_next = `OLV_TXS_L0;
          end
        end
      end
    endcase

    if (!link_next_up || (!link_in_l0 && !link_in_entry) || HAS_L0S == 0) begin
      tx_l0s_next   = `OLV_TXS_L0;
      tx_phase_next = 1'b0;
    end
  end

  // receiver following the peer in L0s
  // In a requested training the receiver follows as in L0 for as long as it
  // still delivers, because the peer may send flits after its FTS run.
  always @(*) begin
    rx_l0s_next = rx_l0s_reg;
    if (!rx_l0s_reg) begin
      rx_l0s_next = rx_eidle_l0s;
    end else if (rx_exit_done) begin
      rx_l0s_next = 1'b0;
    end
    if (!train_check_next && (!link_next_up || (!link_in_l0 && !link_in_entry))) begin
      rx_l0s_next = 1'b0;
    end
  end

  // A training that starts after our EIDLE with target L1 first lets the
  // guard and the way to P1 finish, so that a peer already in L1 sees it as
  // electrical-idle exit. The L1 unit only sees the new link state a cycle
  // later, so the entry cycle is covered here.
  assign settle_next = l1_settle_next || (link_in_entry && l1_eidle_sent_next);

  // transmit lanes in use
  wire tx_l0s_idle_next = (tx_l0s_next == `OLV_TXS_ENTRY && tx_phase_next) ||
                          (tx_l0s_next == `OLV_TXS_L0S);
  wire tx_l0s_down_next = tx_l0s_idle_next || (tx_l0s_next == `OLV_TXS_EXIT && !tx_phase_next);
  wire tx_l0s_owned_next = tx_l0s_idle_next || (tx_l0s_next == `OLV_TXS_EXIT);

  always @(*) begin
    case (link_state_next)
      `OLV_LINK_TRAINING: begin
        in_use_next = settle_next ? {NUM_LANES{1'b0}} : {NUM_LANES{1'b1}};
      end

      `OLV_LINK_L0, `OLV_LINK_L1_ENTRY: begin
        if (l1_eidle_sent_next) begin
          in_use_next = {NUM_LANES{1'b0}};
        end else if (tx_l0s_down_next) begin
          in_use_next = width_tx_wake;
        end else begin
          in_use_next = tx_active | width_tx_wake;
        end
      end

      default: begin
        in_use_next = {NUM_LANES{1'b0}};
      end
    endcase
  end

  // guard period
  // New lanes leaving use restart the count for all lanes in guard, which
  // only lengthens the guard of the earlier ones.
  wire guard_clear = (link_state_next == `OLV_LINK_DISABLED) ||
                     (link_state_next == `OLV_LINK_DOWN) || (link_state_next == `OLV_LINK_L1);
  wire [NUM_LANES-1:0] lane_hold_next = guard_clear ? {NUM_LANES{1'b0}} : in_use_reg;

  always @(*) begin
    guard_lanes_next = guard_lanes_reg;
    guard_count_next = guard_count_reg;

    if (|leaving) begin
      guard_lanes_next = guard_lanes_reg | leaving;
      guard_count_next = GUARD_LOAD;
    end else if (guard_count_reg != 4'd0) begin
      guard_count_next = guard_count_reg - 4'd1;
      if (guard_count_reg == 4'd1) begin
        guard_lanes_next = {NUM_LANES{1'b0}};
      end
    end

    if (guard_clear) begin
      guard_lanes_next = {NUM_LANES{1'b0}};
      guard_count_next = 4'd0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      link_state_reg <= `OLV_LINK_DISABLED;
      tx_l0s_reg <= `OLV_TXS_L0;
      tx_phase_reg <= 1'b0;
      fts_sent_reg <= 8'd0;
      rx_l0s_reg <= 1'b0;
      train_check_reg <= 1'b0;
      down_lane0_idle_reg <= 1'b0;
      ll_retrain_prev_reg <= 1'b0;
      retrain_kept_reg <= 1'b0;
      in_use_reg <= {NUM_LANES{1'b0}};
      in_use_prev_reg <= {NUM_LANES{1'b0}};
      guard_lanes_reg <= {NUM_LANES{1'b0}};
      guard_count_reg <= 4'd0;
    end else begin
      link_state_reg <= link_state_next;
      tx_l0s_reg <= tx_l0s_next;
      tx_phase_reg <= tx_phase_next;
      fts_sent_reg <= fts_sent_next;
      rx_l0s_reg <= rx_l0s_next;
      train_check_reg <= train_check_next;
      down_lane0_idle_reg <= (link_state_reg == `OLV_LINK_DOWN) &&
                             (link_state_next == `OLV_LINK_DOWN) &&
                             (down_lane0_idle_reg || lane0_idle);
      ll_retrain_prev_reg <= ll_retrain_req;
      retrain_kept_reg <= !start_next && (link_state_next != `OLV_LINK_DISABLED) &&
                          (retrain_kept_reg || (link_in_entry && l1_committed && retrain_req));
      in_use_reg <= in_use_next;
      in_use_prev_reg <= in_use_reg;
      guard_lanes_reg <= guard_lanes_next;
      guard_count_reg <= guard_count_next;
    end
  end

  assign link_state = link_state_reg;
  assign tx_l0s_state = tx_l0s_reg;
  assign rx_l0s = rx_l0s_reg;
  assign rx_peer_idle = rx_l0s_reg;

  // PHY power requests
  reg  [2*NUM_LANES-1:0] tx_pstate_next;
  reg  [2*NUM_LANES-1:0] rx_pstate_next;
  wire [  NUM_LANES-1:0] lane_on_next = in_use_next | guard_lanes_next | lane_hold_next;

  always @(*) begin
    for (lane_index = 0; lane_index < NUM_LANES; lane_index = lane_index + 1) begin
      case (link_state_next)
        `OLV_LINK_DISABLED: begin
          tx_pstate_next[2*lane_index+:2] = `OLV_PS_OFF;
          rx_pstate_next[2*lane_index+:2] = `OLV_PS_OFF;
        end

        `OLV_LINK_TRAINING: begin
          if (settle_next && !lane_on_next[lane_index]) begin
            tx_pstate_next[2*lane_index+:2] = `OLV_PS_P1;
          end else begin
            tx_pstate_next[2*lane_index+:2] = `OLV_PS_P0;
          end
          rx_pstate_next[2*lane_index+:2] = `OLV_PS_P0;
        end

        `OLV_LINK_L0, `OLV_LINK_L1_ENTRY: begin
          if (l1_lanes_down_next) begin
            tx_pstate_next[2*lane_index+:2] = `OLV_PS_P1;
          end else if (lane_on_next[lane_index] ||
                       (tx_l0s_next == `OLV_TXS_EXIT && tx_active[lane_index])) begin
            tx_pstate_next[2*lane_index+:2] = `OLV_PS_P0;
          end else if (tx_l0s_idle_next && tx_active[lane_index]) begin
            tx_pstate_next[2*lane_index+:2] = `OLV_PS_P0S;
          end else begin
            tx_pstate_next[2*lane_index+:2] = `OLV_PS_P1;
          end
          if (!l1_rx_down_next && (rx_active[lane_index] || width_rx_wake[lane_index])) begin
            rx_pstate_next[2*lane_index+:2] = `OLV_PS_P0;
          end else begin
            rx_pstate_next[2*lane_index+:2] = `OLV_PS_P1;
          end
        end

        default: begin
          tx_pstate_next[2*lane_index+:2] = `OLV_PS_P1;
          rx_pstate_next[2*lane_index+:2] = `OLV_PS_P1;
        end
      endcase
    end
  end

  // PREQ source
  reg preq_req_next;
  reg [MSG_W-1:0] preq_msg_next;

  always @(*) begin
    preq_req_next = 1'b0;
    preq_msg_next = {MSG_W{1'b0}};

    if (l1_preq_next && link_state_next == `OLV_LINK_L1_ENTRY && tx_l0s_next == `OLV_TXS_L0) begin
      preq_req_next = 1'b1;
      preq_msg_next = l1_preq_msg_next;
    end else if (tx_l0s_next == `OLV_TXS_ENTRY && !tx_phase_next) begin
      preq_req_next = 1'b1;
      preq_msg_next[`OLV_F_TYPE] = `OLV_BT_EIDLE;
    end else if (tx_l0s_next == `OLV_TXS_EXIT && tx_phase_next) begin
      preq_req_next = 1'b1;
      preq_msg_next[`OLV_F_TYPE] = `OLV_BT_FTS;
    end
  end

  assign l1_preq_grant = preq_grant && ((preq_msg[`OLV_F_TYPE] == `OLV_BT_L1REQ) ||
                                        ((preq_msg[`OLV_F_TYPE] == `OLV_BT_EIDLE) &&
                                         preq_msg[`OLV_F_EIDLE_L1]));

  // registered outputs
  wire peer_eidle_now = l1_peer_eidle || (link_in_entry && rx_eidle_l1);

  always @(posedge clk) begin
    if (!rst_n) begin
      phy_tx_pstate_req <= {NUM_LANES{`OLV_PS_OFF}};
      phy_rx_pstate_req <= {NUM_LANES{`OLV_PS_OFF}};
      tx_lane_on <= {NUM_LANES{1'b0}};
      tx_flit_en <= 1'b0;
      tx_ctrl_en <= 1'b0;
      rx_check_en <= 1'b0;
      tx_tmr_exit_run <= 1'b0;
      rx_tmr_exit_run <= 1'b0;
      preq_req <= 1'b0;
      preq_msg <= {MSG_W{1'b0}};
      train_start <= 1'b0;
    end else begin
      phy_tx_pstate_req <= tx_pstate_next;
      phy_rx_pstate_req <= rx_pstate_next;
      tx_lane_on <= lane_on_next;
      tx_flit_en <= (link_state_next == `OLV_LINK_L0) && (tx_l0s_next == `OLV_TXS_L0);
      tx_ctrl_en <= ((link_state_next == `OLV_LINK_TRAINING) && !settle_next) ||
                    (link_next_up && !tx_l0s_owned_next && !l1_eidle_sent_next);
      rx_check_en <= !rx_l0s_next && ((link_state_next == `OLV_LINK_L0) ||
                                       ((link_state_next == `OLV_LINK_L1_ENTRY) && !peer_eidle_now) ||
                                       train_check_next);
      tx_tmr_exit_run <= (tx_l0s_next == `OLV_TXS_EXIT) && !tx_phase_next;
      rx_tmr_exit_run <= rx_l0s_next && !lane0_idle;
      preq_req <= preq_req_next;
      preq_msg <= preq_msg_next;
      train_start <= start_next;
    end
  end

  // events
  always @(posedge clk) begin
    if (!rst_n) begin
      ev_link_up   <= 1'b0;
      ev_link_down <= 1'b0;
      ev_retrain   <= 1'b0;
      ev_l1_enter  <= 1'b0;
      ev_l1_exit   <= 1'b0;
    end else begin
      ev_link_up <= (link_state_reg == `OLV_LINK_TRAINING) && (link_state_next == `OLV_LINK_L0);
      ev_link_down <= (link_state_reg == `OLV_LINK_TRAINING) && (link_state_next == `OLV_LINK_DOWN);
      ev_retrain <= start_next;
      ev_l1_enter <= (link_state_reg == `OLV_LINK_L1_ENTRY) && (link_state_next == `OLV_LINK_L1);
      ev_l1_exit <= (link_state_reg == `OLV_LINK_L1) && start_next;
    end
  end

  olv_lpm_power_l1 u_l1 (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_l1_en         (cfg_l1_en),
      .cfg_tie_break     (cfg_tie_break),
      .cfg_l1_hs_timeout (cfg_l1_hs_timeout),
      .cfg_wake_req      (cfg_wake_req),
      .ll_quiesce_req    (ll_quiesce_req),
      .ll_quiesce_ack    (ll_quiesce_ack),
      .s_tx_valid        (s_tx_valid),
      .link_state        (link_state_reg),
      .l1_start          (l1_start),
      .width_busy        (width_busy),
      .width_wake        ((|width_tx_wake) || (|width_rx_wake)),
      .tx_in_entry       (tx_l0s_reg == `OLV_TXS_ENTRY),
      .guard_over        (guard_over),
      .tx_all_p1         (tx_all_p1),
      .rx_lane0_eidle    (lane0_idle),
      .rx_msg_valid      (rx_msg_valid),
      .rx_msg            (rx_msg),
      .l1_enter          (l1_enter),
      .l1_return         (l1_return),
      .l1_reach          (l1_reach),
      .l1_fail           (l1_fail),
      .l1_eidle_sent_next(l1_eidle_sent_next),
      .l1_lanes_down_next(l1_lanes_down_next),
      .l1_rx_down_next   (l1_rx_down_next),
      .l1_settle_next    (l1_settle_next),
      .l1_busy           (l1_busy),
      .l1_committed      (l1_committed),
      .l1_eidle_due      (l1_eidle_due),
      .l1_wake           (l1_wake),
      .l1_peer_eidle     (l1_peer_eidle),
      .l1_abandon        (ev_l1_abandon),
      .l1_preq_next      (l1_preq_next),
      .l1_preq_msg_next  (l1_preq_msg_next),
      .l1_preq_grant     (l1_preq_grant),
      .presp_req         (presp_req),
      .presp_msg         (presp_msg),
      .presp_grant       (presp_grant)
  );

endmodule
