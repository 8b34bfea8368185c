// Assertions on the power-state controller

`include "olv_lpm_defs.vh"

module olv_lpm_power_checker #(
    parameter HAS_L0S = 1
) (
    input logic clk,
    input logic rst_n,

    input logic cfg_enable,
    input logic cfg_retrain_req,
    input logic ll_retrain_req,

    input logic ll_quiesce_req,
    input logic ll_quiesce_ack,
    input logic s_tx_valid,

    input logic [2*`OLV_NUM_LANES-1:0] phy_tx_pstate_req,
    input logic [2*`OLV_NUM_LANES-1:0] phy_rx_pstate_req,

    input logic [2:0] link_state,
    input logic [1:0] tx_l0s_state,
    input logic       rx_l0s,
    input logic       train_start,
    input logic       train_busy,
    input logic       train_done,
    input logic       train_fail,

    input logic [               1:0] tx_width,
    input logic [               1:0] rx_width,
    input logic                      tx_flit_en,
    input logic                      tx_ctrl_en,
    input logic [`OLV_NUM_LANES-1:0] tx_lane_on,
    input logic [`OLV_NUM_LANES-1:0] width_tx_wake,
    input logic [`OLV_NUM_LANES-1:0] width_rx_wake,

    input logic                  preq_req,
    input logic [`OLV_MSG_W-1:0] preq_msg,
    input logic                  preq_grant,
    input logic                  presp_req,
    input logic [`OLV_MSG_W-1:0] presp_msg,
    input logic                  presp_grant,

    input logic                  cfg_tie_break,
    input logic                  rx_msg_valid,
    input logic [`OLV_MSG_W-1:0] rx_msg,

    input logic rx_check_en,
    input logic rx_peer_idle,
    input logic rx_fault,
    input logic rx_peer_train,
    input logic rx_exit_done,
    input logic tx_tmr_exit_run,
    input logic rx_tmr_exit_run,
    input logic act_tx_exit_expire,
    input logic act_rx_exit_expire,

    input logic ev_link_up,
    input logic ev_link_down,
    input logic ev_retrain,
    input logic ev_l1_enter,
    input logic ev_l1_exit,

    // commit of an L1 entry, and lanes settling before training, from the
    // handshake unit
    input logic l1_commit,
    input logic l1_settling
);

  localparam int NUM_LANES = `OLV_NUM_LANES;

  function automatic logic [NUM_LANES-1:0] lanes_of(input logic [1:0] width);
    case (width)
      `OLV_WIDTH_X8: return 8'hFF;
      `OLV_WIDTH_X4: return 8'h0F;
      `OLV_WIDTH_X2: return 8'h03;
      default: return 8'h00;
    endcase
  endfunction

  // The history starts at the first reset, so that a run from an unknown
  // state is not judged before it.
  // The initial value is deliberate: a run from a random start state must
  // not see a reset that never happened.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  wire off = !rst_n || !reset_seen;

  wire in_disabled = (link_state == `OLV_LINK_DISABLED);
  wire in_training = (link_state == `OLV_LINK_TRAINING);
  wire in_l0 = (link_state == `OLV_LINK_L0);
  wire in_entry = (link_state == `OLV_LINK_L1_ENTRY);
  wire in_l1 = (link_state == `OLV_LINK_L1);
  wire in_down = (link_state == `OLV_LINK_DOWN);

  wire [NUM_LANES-1:0] tx_active = lanes_of(tx_width);
  wire [NUM_LANES-1:0] rx_active = lanes_of(rx_width);

  logic [NUM_LANES-1:0] tx_req_p0;
  logic [NUM_LANES-1:0] tx_req_p0s;
  logic [NUM_LANES-1:0] tx_req_p1;
  logic [NUM_LANES-1:0] tx_req_off;
  logic [NUM_LANES-1:0] rx_req_p0;
  logic [NUM_LANES-1:0] rx_req_p0s;
  logic [NUM_LANES-1:0] rx_req_p1;
  logic [NUM_LANES-1:0] rx_req_off;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      tx_req_p0[lane]  = phy_tx_pstate_req[2*lane+:2] == `OLV_PS_P0;
      tx_req_p0s[lane] = phy_tx_pstate_req[2*lane+:2] == `OLV_PS_P0S;
      tx_req_p1[lane]  = phy_tx_pstate_req[2*lane+:2] == `OLV_PS_P1;
      tx_req_off[lane] = phy_tx_pstate_req[2*lane+:2] == `OLV_PS_OFF;
      rx_req_p0[lane]  = phy_rx_pstate_req[2*lane+:2] == `OLV_PS_P0;
      rx_req_p0s[lane] = phy_rx_pstate_req[2*lane+:2] == `OLV_PS_P0S;
      rx_req_p1[lane]  = phy_rx_pstate_req[2*lane+:2] == `OLV_PS_P1;
      rx_req_off[lane] = phy_rx_pstate_req[2*lane+:2] == `OLV_PS_OFF;
    end
  end

  // link state and its transitions
  link_state_legal :
  assert property (@(posedge clk) disable iff (off) link_state <= `OLV_LINK_DOWN);

  from_disabled :
  assert property (@(posedge clk) disable iff (off) in_disabled |=> in_disabled || in_training);

  from_training :
  assert property (@(posedge clk) disable iff (off)
      in_training |=> in_training || in_l0 || in_down || in_disabled);

  from_l0 :
  assert property (@(posedge clk) disable iff (off)
      in_l0 |=> in_l0 || in_training || in_entry || in_disabled);

  from_l1_entry :
  assert property (@(posedge clk) disable iff (off)
      in_entry |=> in_entry || in_l0 || in_l1 || in_training || in_disabled);

  from_l1 :
  assert property (@(posedge clk) disable iff (off) in_l1 |=> in_l1 || in_training || in_disabled);

  from_down :
  assert property (@(posedge clk) disable iff (off)
      in_down |=> in_down || in_training || in_disabled);

  disable_at_once :
  assert property (@(posedge clk) disable iff (off) !cfg_enable |=> in_disabled);

  enable_trains :
  assert property (@(posedge clk) disable iff (off) in_disabled && cfg_enable |=> in_training);

  train_start_on_entry :
  assert property (@(posedge clk) disable iff (off) train_start == (in_training && !$past(
      in_training
  )));

  training_ends_by_retrain :
  assert property (@(posedge clk) disable iff (off)
      in_training && cfg_enable && train_done |=> in_l0);

  training_fails_by_retrain :
  assert property (@(posedge clk) disable iff (off)
      in_training && cfg_enable && train_fail && !train_done |=> in_down);

  l0_only_after_training_or_entry :
  assert property (@(posedge clk) disable iff (off) in_l0 && !$past(
      in_l0
  ) |-> $past(
      in_training
  ) || $past(
      in_entry
  ));

  // PHY power requests
  off_when_disabled :
  assert property (@(posedge clk) disable iff (off)
      in_disabled |-> (&tx_req_off) && (&rx_req_off) && tx_lane_on == '0);

  // A training that starts after our EIDLE with target L1 first lets the
  // transmit lanes reach P1.
  p0_in_training :
  assert property (@(posedge clk) disable iff (off)
      in_training |-> (&rx_req_p0) && ((tx_req_p0 | tx_req_p1) == '1) &&
      (l1_settling || (&tx_req_p0)));

  // the guard lanes carry IDLE, not TRAIN, while they settle
  no_train_while_settling :
  assert property (@(posedge clk) disable iff (off) in_training && l1_settling && !$past(
      in_l1
  ) |-> !tx_ctrl_en);

  p1_in_l1_and_down :
  assert property (@(posedge clk) disable iff (off)
      in_l1 || in_down |-> (&tx_req_p1) && (&rx_req_p1) && tx_lane_on == '0);

  rx_never_p0s :
  assert property (@(posedge clk) disable iff (off) rx_req_p0s == '0);

  off_only_when_disabled :
  assert property (@(posedge clk) disable iff (off)
      !in_disabled |-> tx_req_off == '0 && rx_req_off == '0);

  p0s_only_in_l0s :
  assert property (@(posedge clk) disable iff (off)
      tx_req_p0s != '0 |-> (HAS_L0S != 0) && tx_l0s_state == `OLV_TXS_L0S &&
      (in_l0 || in_entry) && (tx_req_p0s & ~tx_active) == '0);

  lane_on_means_p0 :
  assert property (@(posedge clk) disable iff (off) (tx_lane_on & ~tx_req_p0) == '0);

  // Widths change at most once per cycle and the requests follow the state
  // of the cycle before, so lanes active both now and before are checked.
  active_tx_p0_in_l0 :
  assert property (@(posedge clk) disable iff (off) in_l0 && $past(
      in_l0
  ) && tx_l0s_state == `OLV_TXS_L0 && $past(
      tx_l0s_state
  ) == `OLV_TXS_L0 |-> ((tx_active & $past(
      tx_active
  ) | $past(
      width_tx_wake
  )) & ~tx_req_p0) == '0);

  active_rx_p0_in_l0 :
  assert property (@(posedge clk) disable iff (off) in_l0 && $past(
      in_l0
  ) |-> ((rx_active & $past(
      rx_active
  ) | $past(
      width_rx_wake
  )) & ~rx_req_p0) == '0);

  idle_tx_lanes_sleep_in_l0 :
  assert property (@(posedge clk) disable iff (off) in_l0 && $past(
      in_l0
  ) |-> (~tx_lane_on & ~$past(
      tx_active
  ) & ~$past(
      width_tx_wake
  ) & ~tx_req_p1) == '0);

  idle_rx_lanes_sleep_in_l0 :
  assert property (@(posedge clk) disable iff (off) in_l0 && $past(
      in_l0
  ) |-> (~$past(
      rx_active
  ) & ~$past(
      width_rx_wake
  ) & ~rx_req_p1) == '0);

  // transmit enables
  flit_en_only_in_l0 :
  assert property (@(posedge clk) disable iff (off)
      tx_flit_en |-> in_l0 && tx_l0s_state == `OLV_TXS_L0);

  flit_en_lanes_ready :
  assert property (@(posedge clk) disable iff (off)
      tx_flit_en |-> (tx_active & ~(tx_lane_on & tx_req_p0)) == '0);

  ctrl_en_states :
  assert property (@(posedge clk) disable iff (off)
      tx_ctrl_en |-> in_training || ((in_l0 || in_entry) &&
      (tx_l0s_state == `OLV_TXS_L0 || tx_l0s_state == `OLV_TXS_ENTRY)));

  ctrl_en_in_training :
  assert property (@(posedge clk) disable iff (off) in_training && !l1_settling |-> tx_ctrl_en);

  // L0s
  if (HAS_L0S == 0) begin : g_no_l0s
    no_l0s_without_build :
    assert property (@(posedge clk) disable iff (off) tx_l0s_state == `OLV_TXS_L0 && !rx_l0s);
  end

  l0s_only_in_l0 :
  assert property (@(posedge clk) disable iff (off)
      tx_l0s_state != `OLV_TXS_L0 |-> in_l0 || in_entry);

  follow_states :
  assert property (@(posedge clk) disable iff (off) rx_l0s |-> in_l0 || in_entry || in_training);

  l0s_entered_from_l0 :
  assert property (@(posedge clk) disable iff (off) tx_l0s_state == `OLV_TXS_ENTRY && $past(
      tx_l0s_state
  ) != `OLV_TXS_ENTRY |-> $past(
      tx_l0s_state
  ) == `OLV_TXS_L0 && $past(
      in_l0
  ));

  l0s_order :
  assert property (@(posedge clk) disable iff (off) $past(
      tx_l0s_state
  ) != tx_l0s_state && $past(
      in_l0 || in_entry
  ) && (in_l0 || in_entry) |-> ($past(
      tx_l0s_state
  ) == `OLV_TXS_L0 && tx_l0s_state == `OLV_TXS_ENTRY) || ($past(
      tx_l0s_state
  ) == `OLV_TXS_ENTRY && tx_l0s_state == `OLV_TXS_L0S) || ($past(
      tx_l0s_state
  ) == `OLV_TXS_L0S && tx_l0s_state == `OLV_TXS_EXIT) || ($past(
      tx_l0s_state
  ) == `OLV_TXS_EXIT && tx_l0s_state == `OLV_TXS_L0));

  tx_exit_run_in_exit :
  assert property (@(posedge clk) disable iff (off)
      tx_tmr_exit_run |-> tx_l0s_state == `OLV_TXS_EXIT);

  rx_exit_run_following :
  assert property (@(posedge clk) disable iff (off) rx_tmr_exit_run |-> rx_l0s);

  peer_idle_is_following :
  assert property (@(posedge clk) disable iff (off) rx_peer_idle == rx_l0s);

  check_en_states :
  assert property (@(posedge clk) disable iff (off)
      rx_check_en |-> !rx_l0s && (in_l0 || in_entry || in_training));

  check_en_in_l0 :
  assert property (@(posedge clk) disable iff (off) in_l0 && !rx_l0s |-> rx_check_en);

  // following in a requested training
  logic ll_retrain_last;

  always_ff @(posedge clk) begin
    ll_retrain_last <= rst_n && ll_retrain_req;
  end

  wire retrain_requested = cfg_retrain_req || (ll_retrain_req && !ll_retrain_last) ||
      (tx_tmr_exit_run && act_tx_exit_expire);
  wire rx_exit_fail = rx_tmr_exit_run && act_rx_exit_expire;
  wire rx_stop = rx_fault || rx_peer_train || rx_exit_fail;

  follow_kept_in_retrain :
  assert property (@(posedge clk) disable iff (off)
      train_start && $past(rx_l0s && retrain_requested && !rx_stop && !rx_exit_done) |-> rx_l0s);

  follow_in_training_only_checked :
  assert property (@(posedge clk) disable iff (off) in_training && rx_l0s |-> $past(
      rx_l0s || rx_check_en
  ));

  follow_end_in_training :
  assert property (@(posedge clk) disable iff (off) in_training && !rx_l0s && $past(
      in_training && rx_l0s
  ) |-> $past(
      rx_exit_done || rx_stop
  ));

  checks_after_follow_in_training :
  assert property (@(posedge clk) disable iff (off) in_training && $past(
      in_training && rx_l0s && rx_exit_done && !rx_stop
  ) |-> rx_check_en);

  // guard period: lanes that leave use carry IDLE for 8 cycles
  guard_after_eidle :
  assert property (@(posedge clk) disable iff (off || !cfg_enable)
      preq_req && preq_grant && preq_msg[`OLV_F_TYPE] == `OLV_BT_EIDLE |=>
      ((tx_lane_on & $past(
      tx_active
  )) == $past(
      tx_active
  )) [* 8]);

  guard_after_narrowing :
  assert property (@(posedge clk) disable iff (off || !cfg_enable) in_l0 && $past(
      in_l0
  ) && (($past(
      tx_active
  ) & ~tx_active) != '0) |-> ((tx_lane_on & $past(
      tx_active
  )) == $past(
      tx_active
  )) [* 8]);

  // injector requests hold their message until granted
  preq_msg_held :
  assert property (@(posedge clk) disable iff (off)
      preq_req && !preq_grant ##1 preq_req |-> $stable(
      preq_msg
  ));

  presp_msg_held :
  assert property (@(posedge clk) disable iff (off)
      presp_req && !presp_grant ##1 presp_req |-> $stable(
      presp_msg
  ));

  preq_types :
  assert property (@(posedge clk) disable iff (off)
      preq_req |-> preq_msg[`OLV_F_TYPE] inside {`OLV_BT_L1REQ, `OLV_BT_EIDLE, `OLV_BT_FTS});

  presp_types :
  assert property (@(posedge clk) disable iff (off)
      presp_req |-> presp_msg[`OLV_F_TYPE] inside {`OLV_BT_L1ACK, `OLV_BT_L1NAK});

  fts_only_in_exit :
  assert property (@(posedge clk) disable iff (off)
      preq_req && preq_msg[`OLV_F_TYPE] == `OLV_BT_FTS |->
      tx_l0s_state == `OLV_TXS_EXIT && (tx_active & ~tx_req_p0) == '0);

  // L1
  l1_commit_with_quiesce :
  assert property (@(posedge clk) disable iff (off)
      l1_commit |-> ll_quiesce_req && ll_quiesce_ack && !s_tx_valid);

  l1_entered_quiesced :
  assert property (@(posedge clk) disable iff (off) in_l1 |-> ll_quiesce_req);

  quiesce_only_around_l1 :
  assert property (@(posedge clk) disable iff (off)
      ll_quiesce_req |-> in_entry || in_l1 || in_training || in_down || $past(
      in_training
  ) || (in_disabled && !$past(
      in_disabled
  )));

  no_flits_in_l1_entry :
  assert property (@(posedge clk) disable iff (off) in_entry |-> !tx_flit_en);

  // L1 answer rules
  wire rx_l1req = rx_msg_valid && rx_msg[`OLV_F_TYPE] == `OLV_BT_L1REQ;
  wire rx_l1ack = rx_msg_valid && rx_msg[`OLV_F_TYPE] == `OLV_BT_L1ACK;
  wire peer_tie = rx_msg[`OLV_F_TIE];
  wire req_grant = preq_grant && preq_msg[`OLV_F_TYPE] == `OLV_BT_L1REQ;
  wire ack_grant = presp_grant && presp_msg[`OLV_F_TYPE] == `OLV_BT_L1ACK;
  wire nak4_grant = presp_grant && presp_msg[`OLV_F_TYPE] == `OLV_BT_L1NAK &&
      presp_msg[`OLV_F_REASON] == `OLV_L1NAK_STATE;

  logic tie_last;
  logic tie_moved;
  logic req_sent;
  logic req_early;
  logic req_crossed;
  logic winner_seen;
  logic ack_received;
  logic nak_due;

  // The tie-break rules are judged only in an entry that keeps the
  // TIE_BREAK it started with, because the specification does not say when
  // a write during the entry takes effect.
  wire tie_held = !tie_moved && !(in_entry && cfg_tie_break != tie_last);
  wire sent_now = req_sent || req_grant;
  wire crossing = in_entry && rx_l1req && sent_now;
  wire clash = crossing && tie_held && !req_crossed && !ack_received &&
      peer_tie == cfg_tie_break;

  always_ff @(posedge clk) begin
    tie_last <= cfg_tie_break;
    if (!rst_n) begin
      tie_moved    <= 1'b0;
      req_sent     <= 1'b0;
      req_early    <= 1'b0;
      req_crossed  <= 1'b0;
      winner_seen  <= 1'b0;
      ack_received <= 1'b0;
      nak_due      <= 1'b0;
    end else begin
      tie_moved    <= in_entry && !tie_held;
      req_sent     <= in_entry && sent_now;
      req_early    <= (in_entry && (req_early || (rx_l1req && !sent_now))) || (in_l0 && rx_l1req);
      req_crossed  <= in_entry && (req_crossed || crossing);
      winner_seen  <= in_entry && (winner_seen || (crossing && peer_tie));
      ack_received <= in_entry && (ack_received || (sent_now && rx_l1ack));
      nak_due      <= clash || (nak_due && in_l0 && !presp_grant);
    end
  end

  l1_tie1_keeps_request :
  assert property (@(posedge clk) disable iff (off)
      in_entry && tie_held && cfg_tie_break && sent_now |-> !ack_grant);

  l1_ack_after_request_to_winner :
  assert property (@(posedge clk) disable iff (off)
      in_entry && tie_held && sent_now && ack_grant |-> !cfg_tie_break && winner_seen);

  // an L1REQ taken in L0 starts the entry as the answering end
  l1_early_request_answered :
  assert property (@(posedge clk) disable iff (off) in_entry && req_early |-> !req_grant);

  l1_equal_ties_leave :
  assert property (@(posedge clk) disable iff (off)
      clash |=> in_l0 || in_training || in_disabled);

  l1_equal_ties_nak4 :
  assert property (@(posedge clk) disable iff (off) nak_due && presp_grant |-> nak4_grant);

  // events
  ev_link_up_rule :
  assert property (@(posedge clk) disable iff (off) ev_link_up == (in_l0 && $past(in_training)));

  ev_link_down_rule :
  assert property (@(posedge clk) disable iff (off) ev_link_down == (in_down && $past(
      in_training
  )));

  ev_retrain_rule :
  assert property (@(posedge clk) disable iff (off) ev_retrain == train_start);

  ev_l1_enter_rule :
  assert property (@(posedge clk) disable iff (off) ev_l1_enter == (in_l1 && !$past(in_l1)));

  ev_l1_exit_rule :
  assert property (@(posedge clk) disable iff (off) ev_l1_exit == (in_training && $past(in_l1)));

  // training runs exactly as long as the retrain unit is busy
  training_follows_retrain :
  assert property (@(posedge clk) disable iff (off)
      in_training |-> train_busy || train_start || train_done || train_fail);

  // coverage
  c_l0 :
  cover property (@(posedge clk) disable iff (off) ev_link_up);
  c_down :
  cover property (@(posedge clk) disable iff (off) ev_link_down);
  c_l0s :
  cover property (@(posedge clk) disable iff (off) tx_l0s_state == `OLV_TXS_L0S);
  c_l0s_exit :
  cover property (@(posedge clk) disable iff (off)
      tx_l0s_state == `OLV_TXS_EXIT ##1 tx_l0s_state == `OLV_TXS_L0);
  c_follow :
  cover property (@(posedge clk) disable iff (off) $fell(rx_l0s) && in_l0);
  c_follow_in_training :
  cover property (@(posedge clk) disable iff (off) $fell(rx_l0s) && in_training && rx_check_en);
  c_l1 :
  cover property (@(posedge clk) disable iff (off) ev_l1_enter);
  c_l1_wake :
  cover property (@(posedge clk) disable iff (off) ev_l1_exit);
  c_l1req_in_own_grant :
  cover property (@(posedge clk) disable iff (off) in_entry && req_grant && rx_l1req);
  c_l1_back :
  cover property (@(posedge clk) disable iff (off) in_l0 && $past(in_entry));
  c_disable :
  cover property (@(posedge clk) disable iff (off) in_disabled && $past(!in_disabled));

endmodule

bind olv_lpm_power olv_lpm_power_checker #(
    .HAS_L0S(HAS_L0S)
) u_power_checker (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_enable(cfg_enable),
    .cfg_retrain_req(cfg_retrain_req),
    .ll_retrain_req(ll_retrain_req),
    .ll_quiesce_req(ll_quiesce_req),
    .ll_quiesce_ack(ll_quiesce_ack),
    .s_tx_valid(s_tx_valid),
    .phy_tx_pstate_req(phy_tx_pstate_req),
    .phy_rx_pstate_req(phy_rx_pstate_req),
    .link_state(link_state),
    .tx_l0s_state(tx_l0s_state),
    .rx_l0s(rx_l0s),
    .train_start(train_start),
    .train_busy(train_busy),
    .train_done(train_done),
    .train_fail(train_fail),
    .tx_width(tx_width),
    .rx_width(rx_width),
    .tx_flit_en(tx_flit_en),
    .tx_ctrl_en(tx_ctrl_en),
    .tx_lane_on(tx_lane_on),
    .width_tx_wake(width_tx_wake),
    .width_rx_wake(width_rx_wake),
    .preq_req(preq_req),
    .preq_msg(preq_msg),
    .preq_grant(preq_grant),
    .presp_req(presp_req),
    .presp_msg(presp_msg),
    .presp_grant(presp_grant),
    .cfg_tie_break(cfg_tie_break),
    .rx_msg_valid(rx_msg_valid),
    .rx_msg(rx_msg),
    .rx_check_en(rx_check_en),
    .rx_peer_idle(rx_peer_idle),
    .rx_fault(rx_fault),
    .rx_peer_train(rx_peer_train),
    .rx_exit_done(rx_exit_done),
    .tx_tmr_exit_run(tx_tmr_exit_run),
    .rx_tmr_exit_run(rx_tmr_exit_run),
    .act_tx_exit_expire(act_tx_exit_expire),
    .act_rx_exit_expire(act_rx_exit_expire),
    .ev_link_up(ev_link_up),
    .ev_link_down(ev_link_down),
    .ev_retrain(ev_retrain),
    .ev_l1_enter(ev_l1_enter),
    .ev_l1_exit(ev_l1_exit),
    .l1_commit        ((u_l1.state_reg == u_l1.ST_WAIT_RESP && u_l1.state_next == u_l1.ST_SEND_EIDLE) ||
                       (u_l1.state_reg == u_l1.ST_ANS_SEND && u_l1.state_next == u_l1.ST_ANS_WAIT)),
    .l1_settling(u_l1.state_reg == u_l1.ST_SETTLE || u_l1.state_reg == u_l1.ST_DOWN ||
                 u_l1.state_reg == u_l1.ST_IN_L1)
);

// Progress of the port: wake, retraining requests, withdrawal and L0s exit
// each reach their state within the bound of the interface specification
// (Bounds). Counts run here from the cause at the port's pins. The formal
// proof power_lanes states the same properties.
module olv_lpm_progress_checker (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        cfg_enable,
    input logic                        cfg_retrain_req,
    input logic                        cfg_wake_req,
    input logic [                 7:0] cfg_fts_count,
    input logic [                11:0] cfg_l0s_exit_timeout,
    input logic [                15:0] cfg_l1_hs_timeout,
    input logic                        ll_retrain_req,
    input logic                        s_tx_valid,
    input logic [  `OLV_NUM_LANES-1:0] phy_rx_eidle,
    input logic [  `OLV_NUM_LANES-1:0] phy_tx_eidle,
    input logic [2*`OLV_NUM_LANES-1:0] phy_tx_pstate,
    input logic [2*`OLV_NUM_LANES-1:0] phy_tx_pstate_req,
    input logic [                 2:0] link_state,
    input logic [                 1:0] tx_l0s_state,
    input logic                        rx_msg_valid,
    input logic [      `OLV_MSG_W-1:0] rx_msg,
    input logic                        presp_grant,
    input logic [      `OLV_MSG_W-1:0] presp_msg
);

  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  wire checking = rst_n && reset_seen;

  wire in_disabled = (link_state == `OLV_LINK_DISABLED);
  wire in_training = (link_state == `OLV_LINK_TRAINING);
  wire in_l0 = (link_state == `OLV_LINK_L0);
  wire in_entry = (link_state == `OLV_LINK_L1_ENTRY);
  wire in_l1 = (link_state == `OLV_LINK_L1);
  wire in_down = (link_state == `OLV_LINK_DOWN);
  wire settled = in_training || in_down || in_disabled;

  // causes
  logic last_ll_retrain;
  logic down_idle_seen;
  logic l1_idle_seen;
  logic acked;
  logic retrain_request;
  logic wake_l1;
  logic wake_down;
  logic retrain;
  logic withdraw;
  logic late_cause;
  logic exit_cause;
  logic l1ack_seen;

  always_comb begin
    retrain_request = cfg_retrain_req || (ll_retrain_req && !last_ll_retrain);
    wake_l1 = in_l1 && (s_tx_valid || cfg_wake_req || retrain_request ||
        (l1_idle_seen && !phy_rx_eidle[0]));
    wake_down = in_down && (cfg_retrain_req || (down_idle_seen && !phy_rx_eidle[0]));
    retrain = cfg_enable && retrain_request && (in_l0 || in_l1 || in_down || (in_entry && !acked));
    withdraw = in_entry && !acked && (s_tx_valid || cfg_wake_req);
    late_cause = cfg_enable && in_entry && acked && (retrain_request || s_tx_valid || cfg_wake_req);
    exit_cause = in_l0 && tx_l0s_state == `OLV_TXS_L0S && s_tx_valid;
    l1ack_seen = (rx_msg_valid && rx_msg[`OLV_F_TYPE] == `OLV_BT_L1ACK) ||
        (presp_grant && presp_msg[`OLV_F_TYPE] == `OLV_BT_L1ACK);
  end

  // counts from each cause until the state is reached
  logic [15:0] wake_l1_count, wake_down_count, retrain_count, withdraw_count, exit_count,
      late_count;
  logic wake_l1_run, wake_down_run, retrain_run, withdraw_run, exit_run, late_run;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_ll_retrain <= 1'b0;
      down_idle_seen  <= 1'b0;
      l1_idle_seen    <= 1'b0;
      acked           <= 1'b0;
      wake_l1_run     <= 1'b0;
      wake_down_run   <= 1'b0;
      retrain_run     <= 1'b0;
      withdraw_run    <= 1'b0;
      exit_run        <= 1'b0;
      late_run        <= 1'b0;
    end else begin
      last_ll_retrain <= ll_retrain_req;
      down_idle_seen  <= in_down && (down_idle_seen || phy_rx_eidle[0]);
      l1_idle_seen    <= in_l1 && (l1_idle_seen || phy_rx_eidle[0]);
      acked           <= in_entry && (acked || l1ack_seen);

      wake_l1_run   <= (wake_l1_run || wake_l1) && !(wake_l1_run && settled);
      wake_l1_count <= (wake_l1_run && !settled) ? wake_l1_count + 16'd1 : 16'd1;

      wake_down_run   <= (wake_down_run || wake_down) && !(wake_down_run && (in_training || in_disabled));
      wake_down_count <= (wake_down_run && !(in_training || in_disabled)) ? wake_down_count + 16'd1 : 16'd1;

      retrain_run   <= (retrain_run || retrain) && !(retrain_run && settled);
      retrain_count <= (retrain_run && !settled) ? retrain_count + 16'd1 : 16'd1;

      withdraw_run   <= (withdraw_run || withdraw) && !(withdraw_run && (settled || in_l0));
      withdraw_count <= (withdraw_run && !(settled || in_l0)) ? withdraw_count + 16'd1 : 16'd1;

      exit_run   <= (exit_run || exit_cause) && !(exit_run && (settled || (in_l0 && tx_l0s_state == `OLV_TXS_L0)));
      exit_count <= (exit_run && !(settled || (in_l0 && tx_l0s_state == `OLV_TXS_L0))) ? exit_count + 16'd1 : 16'd1;

      late_run   <= (late_run || late_cause) && !(late_run && (settled || in_l0));
      late_count <= (late_run && !(settled || in_l0)) ? late_count + 16'd1 : 16'd1;
    end
  end

  // wake in L1 or LINK_DOWN and retraining requests: TRAINING within 2
  a_wake_l1_bound :
  assert property (@(posedge clk) disable iff (!checking) wake_l1_run |-> wake_l1_count <= 16'd2);

  a_wake_down_bound :
  assert property (@(posedge clk) disable iff (!checking) wake_down_run |-> wake_down_count <= 16'd2);

  a_retrain_bound :
  assert property (@(posedge clk) disable iff (!checking) retrain_run |-> retrain_count <= 16'd2);

  // withdrawal before the commit point: L0 within 8
  a_withdraw_bound :
  assert property (@(posedge clk) disable iff (!checking) withdraw_run |-> withdraw_count <= 16'd8);

  // after the commit point: TRAINING or L0 within 2 x L1_HS_TIMEOUT + 16
  a_committed_bound :
  assert property (@(posedge clk) disable iff (!checking)
      late_run |-> 17'(late_count) <= 17'(cfg_l1_hs_timeout) * 17'd2 + 17'd16);

  // L0s exit: flits resume within EXIT_TIMEOUT + FTS_COUNT + 8
  a_exit_bound :
  assert property (@(posedge clk) disable iff (!checking)
      exit_run |-> exit_count <= 16'(cfg_l0s_exit_timeout) + 16'(cfg_fts_count) + 16'd8);

  // a lane out of electrical idle is requested and reported in P0
  for (genvar lane = 0; lane < `OLV_NUM_LANES; lane++) begin : g_lane
    a_word_requested_p0 :
    assert property (@(posedge clk) disable iff (!checking)
        !phy_tx_eidle[lane] |-> phy_tx_pstate_req[2*lane+:2] == `OLV_PS_P0 &&
        phy_tx_pstate[2*lane+:2] == `OLV_PS_P0);
  end

  c_exit :
  cover property (@(posedge clk) disable iff (!checking) exit_run && in_l0 && tx_l0s_state == `OLV_TXS_L0);

endmodule

bind olv_lpm olv_lpm_progress_checker u_progress_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .cfg_enable          (cfg_enable),
    .cfg_retrain_req     (cfg_retrain_req),
    .cfg_wake_req        (cfg_wake_req),
    .cfg_fts_count       (cfg_fts_count),
    .cfg_l0s_exit_timeout(cfg_l0s_exit_timeout),
    .cfg_l1_hs_timeout   (cfg_l1_hs_timeout),
    .ll_retrain_req      (ll_retrain_req),
    .s_tx_valid          (s_tx_valid),
    .phy_rx_eidle        (phy_rx_eidle),
    .phy_tx_eidle        (phy_tx_eidle),
    .phy_tx_pstate       (phy_tx_pstate),
    .phy_tx_pstate_req   (phy_tx_pstate_req),
    .link_state          (link_state),
    .tx_l0s_state        (tx_l0s_state),
    .rx_msg_valid        (rx_msg_valid),
    .rx_msg              (rx_msg),
    .presp_grant         (src_grant[`OLV_SRC_PRESP]),
    .presp_msg           (src_msg[`OLV_SRC_PRESP*`OLV_MSG_W+:`OLV_MSG_W])
);

// Width negotiation against L1 entry. The two units decide in the same
// cycle, each from the other's registered state, so the checker takes both
// decisions from inside the port.
module olv_lpm_meet_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       ini_start,
    input logic       rsp_new,
    input logic       l1_enter,
    input logic [2:0] link_state,
    input logic [2:0] link_state_next
);

  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  wire checking = rst_n && reset_seen;

  // a negotiation starts in either role, and L1_ENTRY is entered
  wire width_start = ini_start || rsp_new;
  wire entry_start = l1_enter ||
      (link_state == `OLV_LINK_L0 && link_state_next == `OLV_LINK_L1_ENTRY);

  a_no_entry_at_width_start :
  assert property (@(posedge clk) disable iff (!checking) !(width_start && entry_start));

endmodule

bind olv_lpm olv_lpm_meet_checker u_meet_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .ini_start      (u_width.ini_start),
    .rsp_new        (u_width.rsp_new),
    .l1_enter       (u_power.l1_enter),
    .link_state     (u_power.link_state_reg),
    .link_state_next(u_power.link_state_next)
);
