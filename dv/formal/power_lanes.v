// Formal harness of the power-state controller with the timers and the transmit path

`include "olv_lpm_defs.vh"

module power_lanes #(
    parameter LANE_W = 40
) (
    input wire clk,
    input wire rst_n,

    // software
    input wire cfg_enable,
    input wire cfg_l0s_en,
    input wire cfg_l1_en,
    input wire cfg_tie_break,
    input wire cfg_retrain_req,
    input wire cfg_wake_req,

    // link layer
    input wire                             ll_quiesce_ack,
    input wire                             ll_retrain_req,
    input wire                             s_tx_valid,
    input wire [`OLV_NUM_LANES*LANE_W-1:0] s_tx_data,

    // PHY
    input wire [2*`OLV_NUM_LANES-1:0] phy_tx_pstate,
    input wire [2*`OLV_NUM_LANES-1:0] phy_rx_pstate,
    input wire [  `OLV_NUM_LANES-1:0] phy_rx_eidle,

    // retraining unit
    input wire train_busy,
    input wire train_done,
    input wire train_fail,
    input wire peer_l0s_cap,
    input wire tx_width_load,
    input wire [1:0] tx_width_value,
    input wire [1:0] rx_width,

    // retraining unit's injector source
    input wire                   train_req,
    input wire [`OLV_MSG_W-1:0]  train_msg,

    // width engine's receive side
    input wire                      cfg_target_write,
    input wire [               1:0] cfg_target_width,
    input wire                      peer_x2_cap,
    input wire [`OLV_NUM_LANES-1:0] phy_rx_lock,
    input wire [`OLV_NUM_LANES-1:0] rx_lane_train,
    input wire                      dsk_done,
    input wire                      dsk_fit,
    input wire                      rx_armed,
    input wire                      rx_marker_seen,

    // receive path
    input wire                  rx_msg_valid,
    input wire [`OLV_MSG_W-1:0] rx_msg,
    input wire                  rx_fault,
    input wire                  rx_peer_train,
    input wire                  rx_exit_done
);

  localparam NUM_LANES = `OLV_NUM_LANES;
  localparam MSG_W = `OLV_MSG_W;

  // small register values, fixed for the run
  (* anyconst *) reg [ 7:0] cfg_fts_count;
  (* anyconst *) reg [15:0] cfg_l1_hs_timeout;
  (* anyconst *) reg [11:0] cfg_l0s_idle;
  (* anyconst *) reg [18:0] cfg_l1_idle;
  (* anyconst *) reg [11:0] cfg_exit_timeout;

  always @(*) begin
    assume (cfg_fts_count <= 8'd2);
    assume (cfg_l1_hs_timeout >= 16'd1 && cfg_l1_hs_timeout <= 16'd4);
    assume (cfg_l0s_idle >= 12'd1 && cfg_l0s_idle <= 12'd3);
    assume (cfg_l1_idle >= 19'd1 && cfg_l1_idle <= 19'd3);
    assume (cfg_exit_timeout >= 12'd1 && cfg_exit_timeout <= 12'd6);
`ifdef CHECK_COMMITTED
    assume (cfg_fts_count == 8'd0);
    assume (cfg_l0s_idle == 12'd1);
    assume (cfg_l1_idle == 19'd1);
    assume (cfg_exit_timeout == 12'd1);
    assume (cfg_l1_hs_timeout <= 16'd2);
`endif
  end

  // power controller
  wire                       ll_quiesce_req;
  wire [2*NUM_LANES-1:0]     phy_tx_pstate_req;
  wire [2*NUM_LANES-1:0]     phy_rx_pstate_req;
  wire [              2:0] link_state;
  wire [              1:0] tx_l0s_state;
  wire                     rx_l0s;
  wire                     l1_eidle_due;
  wire                     train_start;
  wire [              1:0] tx_width;
  wire                     tx_flit_busy;
  wire                     tx_req_pending;
  wire                     tx_flit_en;
  wire                     tx_ctrl_en;
  wire [    NUM_LANES-1:0] tx_lane_on;
  wire                     preq_req;
  wire [        MSG_W-1:0] preq_msg;
  wire                     presp_req;
  wire [        MSG_W-1:0] presp_msg;
  wire                     rx_check_en;
  wire                     rx_peer_idle;
  wire                     act_tx_l0s_expire;
  wire                     act_l1_expire;
  wire                     act_tx_exit_expire;
  wire                     act_rx_exit_expire;
  wire                     tx_tmr_exit_run;
  wire                     rx_tmr_exit_run;
  wire                     ev_link_up;
  wire                     ev_link_down;
  wire                     ev_retrain;
  wire                     ev_l1_enter;
  wire                     ev_l1_exit;
  wire                     ev_l1_abandon;

  // transmit path
  wire                          s_tx_ready;
  wire [NUM_LANES*LANE_W-1:0]   phy_tx_data;
  wire [       NUM_LANES-1:0]   phy_tx_ctrl;
  wire [       NUM_LANES-1:0]   phy_tx_eidle;
  wire [    `OLV_NUM_SRC-1:0]   src_req;
  wire [`OLV_NUM_SRC*MSG_W-1:0] src_msg;
  wire [    `OLV_NUM_SRC-1:0]   src_grant;

  assign src_req = {wreq_req, preq_req, presp_req, wresp_req, train_req, marker_req};
  assign src_msg = {wreq_msg, preq_msg, presp_msg, wresp_msg, train_msg, marker_msg};

  // width engine
  wire                 marker_req;
  wire [    MSG_W-1:0] marker_msg;
  wire                 wresp_req;
  wire [    MSG_W-1:0] wresp_msg;
  wire                 wreq_req;
  wire [    MSG_W-1:0] wreq_msg;
  wire [NUM_LANES-1:0] width_tx_wake;
  wire [NUM_LANES-1:0] width_rx_wake;
  wire                 width_busy;
  wire                 dsk_up_req;
  wire [          1:0] dsk_up_width;
  wire                 rx_arm;
  wire [          1:0] rx_arm_width;
  wire [          1:0] rx_arm_tag;
  wire                 rx_disarm;
  wire [          3:0] width_result;
  wire                 ev_width_done;
  wire                 ev_width_fail;
  wire                 ev_marker_deadline;

  (* anyconst *) reg [11:0] cfg_resp_timeout;
  (* anyconst *) reg [ 2:0] cfg_retry_count;
  (* anyconst *) reg [15:0] cfg_upshift_timeout;
  (* anyconst *) reg [15:0] cfg_marker_deadline;

  always @(*) begin
    assume (cfg_resp_timeout >= 12'd1 && cfg_resp_timeout <= 12'd3);
    assume (cfg_retry_count <= 3'd1);
    assume (cfg_upshift_timeout >= 16'd1 && cfg_upshift_timeout <= 16'd3);
    assume (cfg_marker_deadline >= 16'd1 && cfg_marker_deadline <= 16'd6);
  end

  olv_lpm_width #(
      .HAS_X2(1)
  ) u_width (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_target_width   (cfg_target_width),
      .cfg_target_write   (cfg_target_write),
      .cfg_resp_timeout   (cfg_resp_timeout),
      .cfg_retry_count    (cfg_retry_count),
      .cfg_upshift_timeout(cfg_upshift_timeout),
      .cfg_marker_deadline(cfg_marker_deadline),
      .link_state         (link_state),
      .l1_eidle_due       (l1_eidle_due),
      .train_start        (train_start),
      .train_done         (train_done),
      .peer_x2_cap        (peer_x2_cap),
      .tx_width           (tx_width),
      .rx_width           (rx_width),
      .rx_msg_valid       (rx_msg_valid),
      .rx_msg             (rx_msg),
      .phy_rx_lock        (phy_rx_lock),
      .rx_lane_train      (rx_lane_train),
      .dsk_up_req         (dsk_up_req),
      .dsk_up_width       (dsk_up_width),
      .dsk_done           (dsk_done),
      .dsk_fit            (dsk_fit),
      .rx_arm             (rx_arm),
      .rx_arm_width       (rx_arm_width),
      .rx_arm_tag         (rx_arm_tag),
      .rx_disarm          (rx_disarm),
      .rx_armed           (rx_armed),
      .rx_marker_seen     (rx_marker_seen),
      .marker_req         (marker_req),
      .marker_msg         (marker_msg),
      .marker_grant       (src_grant[`OLV_SRC_MARKER]),
      .wresp_req          (wresp_req),
      .wresp_msg          (wresp_msg),
      .wresp_grant        (src_grant[`OLV_SRC_WRESP]),
      .wreq_req           (wreq_req),
      .wreq_msg           (wreq_msg),
      .wreq_grant         (src_grant[`OLV_SRC_WREQ]),
      .width_tx_wake      (width_tx_wake),
      .width_rx_wake      (width_rx_wake),
      .width_busy         (width_busy),
      .width_result       (width_result),
      .ev_width_done      (ev_width_done),
      .ev_width_fail      (ev_width_fail),
      .ev_marker_deadline (ev_marker_deadline)
  );

  olv_lpm_power #(
      .HAS_L0S(1)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_enable        (cfg_enable),
      .cfg_l0s_en        (cfg_l0s_en),
      .cfg_l1_en         (cfg_l1_en),
      .cfg_tie_break     (cfg_tie_break),
      .cfg_retrain_req   (cfg_retrain_req),
      .cfg_wake_req      (cfg_wake_req),
      .cfg_fts_count     (cfg_fts_count),
      .cfg_l1_hs_timeout (cfg_l1_hs_timeout),
      .ll_quiesce_req    (ll_quiesce_req),
      .ll_quiesce_ack    (ll_quiesce_ack),
      .ll_retrain_req    (ll_retrain_req),
      .s_tx_valid        (s_tx_valid),
      .phy_tx_pstate     (phy_tx_pstate),
      .phy_rx_pstate     (phy_rx_pstate),
      .phy_rx_eidle      (phy_rx_eidle),
      .phy_tx_pstate_req (phy_tx_pstate_req),
      .phy_rx_pstate_req (phy_rx_pstate_req),
      .link_state        (link_state),
      .tx_l0s_state      (tx_l0s_state),
      .rx_l0s            (rx_l0s),
      .l1_eidle_due      (l1_eidle_due),
      .train_start       (train_start),
      .train_busy        (train_busy),
      .train_done        (train_done),
      .train_fail        (train_fail),
      .peer_l0s_cap      (peer_l0s_cap),
      .tx_width          (tx_width),
      .rx_width          (rx_width),
      .tx_flit_busy      (tx_flit_busy),
      .tx_req_pending    (tx_req_pending),
      .tx_flit_en        (tx_flit_en),
      .tx_ctrl_en        (tx_ctrl_en),
      .tx_lane_on        (tx_lane_on),
      .preq_req          (preq_req),
      .preq_msg          (preq_msg),
      .preq_grant        (src_grant[`OLV_SRC_PREQ]),
      .presp_req         (presp_req),
      .presp_msg         (presp_msg),
      .presp_grant       (src_grant[`OLV_SRC_PRESP]),
      .width_tx_wake     (width_tx_wake),
      .width_rx_wake     (width_rx_wake),
      .width_busy        (width_busy),
      .rx_msg_valid      (rx_msg_valid),
      .rx_msg            (rx_msg),
      .rx_fault          (rx_fault),
      .rx_peer_train     (rx_peer_train),
      .rx_exit_done      (rx_exit_done),
      .rx_check_en       (rx_check_en),
      .rx_peer_idle      (rx_peer_idle),
      .act_tx_l0s_expire (act_tx_l0s_expire),
      .act_l1_expire     (act_l1_expire),
      .act_tx_exit_expire(act_tx_exit_expire),
      .act_rx_exit_expire(act_rx_exit_expire),
      .tx_tmr_exit_run   (tx_tmr_exit_run),
      .rx_tmr_exit_run   (rx_tmr_exit_run),
      .ev_link_up        (ev_link_up),
      .ev_link_down      (ev_link_down),
      .ev_retrain        (ev_retrain),
      .ev_l1_enter       (ev_l1_enter),
      .ev_l1_exit        (ev_l1_exit),
      .ev_l1_abandon     (ev_l1_abandon)
  );

  // activity as the top wires it
  wire tx_busy = s_tx_valid || tx_flit_busy || tx_req_pending;
  wire rx_busy = rx_msg_valid && (rx_msg[`OLV_F_TYPE] != `OLV_BT_IDLE);

  olv_lpm_activity u_activity (
      .clk                 (clk),
      .rst_n               (rst_n),
      .link_state          (link_state),
      .tx_l0s_state        (tx_l0s_state),
      .tx_busy             (tx_busy),
      .rx_busy             (rx_busy),
      .cfg_l0s_idle        (cfg_l0s_idle),
      .cfg_l1_idle         (cfg_l1_idle),
      .cfg_l0s_exit_timeout(cfg_exit_timeout),
      .tx_tmr_exit_run     (tx_tmr_exit_run),
      .rx_tmr_exit_run     (rx_tmr_exit_run),
      .act_tx_l0s_expire   (act_tx_l0s_expire),
      .act_l1_expire       (act_l1_expire),
      .act_tx_exit_expire  (act_tx_exit_expire),
      .act_rx_exit_expire  (act_rx_exit_expire)
  );

  olv_lpm_tx #(
      .LANE_W(LANE_W),
      .HAS_X2(1)
  ) u_tx (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_tx_valid    (s_tx_valid),
      .s_tx_ready    (s_tx_ready),
      .s_tx_data     (s_tx_data),
      .phy_tx_data   (phy_tx_data),
      .phy_tx_ctrl   (phy_tx_ctrl),
      .phy_tx_eidle  (phy_tx_eidle),
      .phy_tx_pstate (phy_tx_pstate),
      .cfg_enable    (cfg_enable),
      .tx_flit_en    (tx_flit_en),
      .tx_ctrl_en    (tx_ctrl_en),
      .tx_lane_on    (tx_lane_on),
      .tx_train_lanes(width_tx_wake),
      .tx_width_load (tx_width_load),
      .tx_width_value(tx_width_value),
      .src_req       (src_req),
      .src_msg       (src_msg),
      .src_grant     (src_grant),
      .tx_width      (tx_width),
      .tx_flit_busy  (tx_flit_busy),
      .tx_req_pending(tx_req_pending)
  );

  // reset in the first cycle
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (!rst_n);

  // Registers: the target changes only with its write pulse.
  reg [1:0] last_target;
  always @(posedge clk) last_target <= cfg_target_width;
  always @(*) if (started && rst_n && cfg_target_width != last_target) assume (cfg_target_write);

  // Link layer: valid held until taken.
  reg last_waiting = 1'b0;
  always @(posedge clk) last_waiting <= rst_n && s_tx_valid && !s_tx_ready;
  always @(*) if (last_waiting) assume (s_tx_valid);

  // Retraining unit: results only in TRAINING, one at a time, and the
  // width load pulses with its training entry or its success. It asks for
  // slots only in TRAINING.
  always @(*) begin
    if (train_req) assume (link_state == `OLV_LINK_TRAINING);
    if (train_done || train_fail) assume (link_state == `OLV_LINK_TRAINING && !train_start);
    assume (!(train_done && train_fail));
    if (tx_width_load) assume (link_state == `OLV_LINK_TRAINING);
  end

  wire in_disabled = (link_state == `OLV_LINK_DISABLED);
  wire in_training = (link_state == `OLV_LINK_TRAINING);
  wire in_l0 = (link_state == `OLV_LINK_L0);
  wire in_entry = (link_state == `OLV_LINK_L1_ENTRY);
  wire in_l1 = (link_state == `OLV_LINK_L1);
  wire in_down = (link_state == `OLV_LINK_DOWN);

  // requests per lane
  reg [NUM_LANES-1:0] tx_p0, tx_p0s, tx_p1, tx_off;
  reg [NUM_LANES-1:0] rx_p0, rx_p0s, rx_p1, rx_off;
  reg [NUM_LANES-1:0] tx_reported_p0;
  reg [NUM_LANES-1:0] tx_active;
  integer lane;
  always @(*) begin
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin
      tx_p0[lane]  = phy_tx_pstate_req[2*lane+:2] == `OLV_PS_P0;
      tx_p0s[lane] = phy_tx_pstate_req[2*lane+:2] == `OLV_PS_P0S;
      tx_p1[lane]  = phy_tx_pstate_req[2*lane+:2] == `OLV_PS_P1;
      tx_off[lane] = phy_tx_pstate_req[2*lane+:2] == `OLV_PS_OFF;
      rx_p0[lane]  = phy_rx_pstate_req[2*lane+:2] == `OLV_PS_P0;
      rx_p0s[lane] = phy_rx_pstate_req[2*lane+:2] == `OLV_PS_P0S;
      rx_p1[lane]  = phy_rx_pstate_req[2*lane+:2] == `OLV_PS_P1;
      rx_off[lane] = phy_rx_pstate_req[2*lane+:2] == `OLV_PS_OFF;
      tx_reported_p0[lane] = phy_tx_pstate[2*lane+:2] == `OLV_PS_P0;
    end
    case (tx_width)
      `OLV_WIDTH_X8: tx_active = 8'hFF;
      `OLV_WIDTH_X4: tx_active = 8'h0F;
      `OLV_WIDTH_X2: tx_active = 8'h03;
      default:       tx_active = 8'h00;
    endcase
  end

  // Progress. Each cause starts a count that runs until the port reaches
  // the state named, and the count must stay below the bound.
  wire exit_target = in_l0 && tx_l0s_state == `OLV_TXS_L0;
  wire settled = in_training || in_down || in_disabled;

  reg       last_lane0_idle = 1'b0;
  reg       down_idle_seen = 1'b0;
  reg       l1_idle_seen = 1'b0;
  reg       last_ll_retrain = 1'b0;
  reg       acked = 1'b0;
  reg [5:0] wake_l1_count = 6'd0;
  reg       wake_l1_run = 1'b0;
  reg [5:0] wake_down_count = 6'd0;
  reg       wake_down_run = 1'b0;
  reg [5:0] retrain_count = 6'd0;
  reg       retrain_run = 1'b0;
  reg [5:0] withdraw_count = 6'd0;
  reg       withdraw_run = 1'b0;
  reg [5:0] exit_count = 6'd0;
  reg       exit_run = 1'b0;
  reg [5:0] late_count = 6'd0;
  reg       late_run = 1'b0;

  wire wake_l1 = in_l1 && (s_tx_valid || cfg_wake_req || cfg_retrain_req ||
      (l1_idle_seen && !phy_rx_eidle[0]));
  wire wake_down = in_down && (cfg_retrain_req || (down_idle_seen && !phy_rx_eidle[0]));
  wire retrain_request = cfg_retrain_req || (ll_retrain_req && !last_ll_retrain);
  wire retrain = cfg_enable && retrain_request && (in_l0 || in_l1 || in_down || (in_entry && !acked));
  wire late_cause = cfg_enable && in_entry && acked && (retrain_request || s_tx_valid || cfg_wake_req);
  wire withdraw = in_entry && !acked && (s_tx_valid || cfg_wake_req);
  wire l1ack_seen = (rx_msg_valid && rx_msg[`OLV_F_TYPE] == `OLV_BT_L1ACK) ||
      (src_grant[`OLV_SRC_PRESP] && presp_msg[`OLV_F_TYPE] == `OLV_BT_L1ACK);
  wire exit_cause = in_l0 && tx_l0s_state == `OLV_TXS_L0S && s_tx_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      last_lane0_idle <= 1'b0;
      down_idle_seen  <= 1'b0;
      l1_idle_seen    <= 1'b0;
      last_ll_retrain <= 1'b0;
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

      wake_l1_run   <= (wake_l1_run || wake_l1) && !(settled && wake_l1_run);
      wake_l1_count <= (wake_l1_run && !settled) ? wake_l1_count + 6'd1 : 6'd1;

      wake_down_run   <= (wake_down_run || wake_down) && !(in_training || in_disabled);
      wake_down_count <= (wake_down_run && !(in_training || in_disabled)) ? wake_down_count + 6'd1 : 6'd1;

      retrain_run   <= (retrain_run || retrain) && !(retrain_run && settled);
      retrain_count <= (retrain_run && !settled) ? retrain_count + 6'd1 : 6'd1;

      withdraw_run   <= (withdraw_run || withdraw) && !(withdraw_run && (settled || in_l0));
      withdraw_count <= (withdraw_run && !(settled || in_l0)) ? withdraw_count + 6'd1 : 6'd1;

      exit_run   <= (exit_run || exit_cause) && !(exit_run && (settled || exit_target));
      exit_count <= (exit_run && !(settled || exit_target)) ? exit_count + 6'd1 : 6'd1;

      late_run   <= (late_run || late_cause) && !(late_run && (settled || in_l0));
      late_count <= (late_run && !(settled || in_l0)) ? late_count + 6'd1 : 6'd1;
    end
  end

  // L1_ENTRY is entered only while both width roles are idle, which includes
  // the cycle of a negotiation start. A start in the entry cycle would show
  // in the first cycle of L1_ENTRY as a WREQ or width response requested, or
  // as receive lanes woken.
  reg last_in_l0 = 1'b0;
  always @(posedge clk) last_in_l0 <= rst_n && in_l0;

`ifdef CHECK_STATES
  always @(*) begin
    if (started && rst_n) begin
      if (in_entry && last_in_l0) assert (!wreq_req && !wresp_req && width_rx_wake == 8'h00);

      // requests by link state
      if (in_disabled) assert (&tx_off && &rx_off);
      if (in_training) assert (&rx_p0 && &(tx_p0 | tx_p1));
      if (in_l1 || in_down) assert (&tx_p1 && &rx_p1);
      assert (rx_p0s == 8'h00);
      if (!in_disabled) assert (tx_off == 8'h00 && rx_off == 8'h00);
      if (tx_p0s != 8'h00) assert ((in_l0 || in_entry) && tx_l0s_state == `OLV_TXS_L0S &&
          (tx_p0s & ~tx_active) == 8'h00);

      // a lane carries a word only when requested and reported in P0
      assert ((~phy_tx_eidle & ~(tx_p0 & tx_reported_p0 & tx_lane_on)) == 8'h00);
    end
  end
`endif

  // Following the peer in L0s into a requested training. The causes are
  // taken from the pins of the power controller in the cycle before.
  wire retrain_cause = retrain_request || (tx_tmr_exit_run && act_tx_exit_expire);
  wire rx_stop = rx_fault || rx_peer_train || (rx_tmr_exit_run && act_rx_exit_expire);

  reg  last_follow = 1'b0;
  reg  last_check = 1'b0;
  reg  last_in_training = 1'b0;
  reg  last_cause = 1'b0;
  reg  last_stop = 1'b0;
  reg  last_exit_done = 1'b0;

  always @(posedge clk) begin
    last_follow      <= rst_n && rx_l0s;
    last_check       <= rst_n && rx_check_en;
    last_in_training <= rst_n && in_training;
    last_cause       <= rst_n && retrain_cause;
    last_stop        <= rst_n && rx_stop;
    last_exit_done   <= rst_n && rx_exit_done;
  end

`ifdef CHECK_STATES
  always @(*) begin
    if (started && rst_n) begin
      if (rx_l0s) assert (in_l0 || in_entry || in_training);
      if (rx_check_en) assert (!rx_l0s);

      // kept at a requested entry, and in training only while delivering
      if (train_start && last_follow && last_cause && !last_stop && !last_exit_done) assert (rx_l0s);
      if (in_training && rx_l0s) assert (last_follow || last_check);

      // ended in training by the exit or a receive fault, checks on after the exit
      if (in_training && last_in_training && last_follow && !rx_l0s) assert (last_exit_done || last_stop);
      if (in_training && last_in_training && last_follow && last_exit_done && !last_stop)
        assert (rx_check_en);
    end
  end
`endif

`ifdef CHECK_PROGRESS
  always @(*) begin
    if (started && rst_n) begin
      // wake in L1 or LINK_DOWN, retraining requests: training within 2
      if (wake_l1_run) assert (wake_l1_count <= 6'd2);
      if (wake_down_run) assert (wake_down_count <= 6'd2);
      if (retrain_run) assert (retrain_count <= 6'd2);

      // L0s exit: flits resume within EXIT_TIMEOUT + FTS_COUNT + 8
      if (exit_run) assert (exit_count <= cfg_exit_timeout + cfg_fts_count + 12'd8);
    end
  end
`endif

`ifdef CHECK_WITHDRAW
  // withdrawal before the commit point: back in L0 within 8
  always @(*) if (started && rst_n && withdraw_run) assert (withdraw_count <= 6'd8);
`endif

`ifdef CHECK_COMMITTED

  // Registers of the power controller and the timer bank. The script of the
  // committed task drives these wires from them, because the Verilog front
  // end takes no hierarchical names, and it stops on a name that is missing.
  // The state codes are those of the L1 unit after its commit point.
  localparam [3:0] L1_ANSWER_WAIT = 4'd7;
  localparam [3:0] L1_SEND_EIDLE = 4'd8;
  localparam [3:0] L1_DOWN = 4'd9;

  wire [ 3:0] l1_state;
  wire [15:0] l1_timer;
  wire        retrain_kept;
  wire        wake_pending;
  wire [11:0] tx_timer;
  wire [11:0] rx_timer;
  wire [18:0] idle_timer;

  wire l1_answer_wait = (l1_state == L1_ANSWER_WAIT);
  wire l1_send_eidle = (l1_state == L1_SEND_EIDLE);
  wire l1_down = (l1_state == L1_DOWN);
  wire l1_committed = l1_answer_wait || l1_send_eidle || l1_down;

  // Helper invariants, proved along with the bound. They tie the count to the
  // handshake timer at each step after the commit point, a relation that PDR
  // otherwise has to find for itself.
  always @(*) begin
    if (started && rst_n) begin
      // timers with a limit of 1 stay at zero
      assert (tx_timer == 12'd0);
      assert (rx_timer == 12'd0);
      assert (idle_timer == 19'd0);

      // handshake waits and transmit path after the commit point
      if (l1_answer_wait || l1_down) assert (l1_timer <= cfg_l1_hs_timeout);
      if (l1_committed) assert (!tx_flit_busy);

      // a late cause ends the entry at once, or is kept until L1
      if (late_run) assert (!in_down);
      if (late_run && in_entry && !l1_committed) assert (late_count <= 6'd2);
      if (late_run && ((in_entry && l1_committed) || in_l1))
        assert (retrain_kept || wake_pending || last_waiting);

      // count against the handshake timer
      if (late_run && in_entry && (l1_answer_wait || l1_send_eidle)) assert (late_count <= l1_timer);
      if (l1_send_eidle) assert (l1_timer <= cfg_l1_hs_timeout + 16'd3);
      if (late_run && ((in_entry && l1_down) || in_l1))
        assert (late_count <= l1_timer + cfg_l1_hs_timeout + 16'd4);
    end
  end

  // wake or retraining request after the commit point: training (or L0)
  // within L1_HS_TIMEOUT + 16
  always @(*) if (started && rst_n && late_run) assert (late_count <= cfg_l1_hs_timeout + 16'd16);
`endif

`ifdef CHECK_ANSWER

  // The specification does not say when a TIE_BREAK write during L1_ENTRY
  // takes effect, so the answer rules are proved for a value held from the
  // last cycle before the entry to its end.
  reg last_tie_break = 1'b0;
  always @(posedge clk) last_tie_break <= cfg_tie_break;
  always @(*) if (started && in_entry) assume (cfg_tie_break == last_tie_break);

  // handshake blocks at the port's pins
  wire rx_l1req = rx_msg_valid && rx_msg[`OLV_F_TYPE] == `OLV_BT_L1REQ;
  wire rx_l1ack = rx_msg_valid && rx_msg[`OLV_F_TYPE] == `OLV_BT_L1ACK;
  wire peer_tie = rx_msg[`OLV_F_TIE];
  wire req_grant = src_grant[`OLV_SRC_PREQ] && preq_msg[`OLV_F_TYPE] == `OLV_BT_L1REQ;
  wire resp_grant = src_grant[`OLV_SRC_PRESP];
  wire ack_grant = resp_grant && presp_msg[`OLV_F_TYPE] == `OLV_BT_L1ACK;
  wire nak4_grant = resp_grant && presp_msg[`OLV_F_TYPE] == `OLV_BT_L1NAK &&
      presp_msg[`OLV_F_REASON] == `OLV_L1NAK_STATE;

  // history of one entry
  reg req_sent = 1'b0;
  reg req_early = 1'b0;
  reg req_crossed = 1'b0;
  reg winner_seen = 1'b0;
  reg ack_received = 1'b0;
  reg nak_due = 1'b0;
  reg clash_last = 1'b0;
  reg coincided = 1'b0;
  reg clash_coincided = 1'b0;

  // Equal tie-breaks are judged on the first L1REQ at or after our own
  // grant, as long as no L1ACK has committed the entry.
  wire sent_now = req_sent || req_grant;
  wire crossing = in_entry && rx_l1req && sent_now;
  wire clash = crossing && !req_crossed && !ack_received && peer_tie == cfg_tie_break;
  wire coincidence = in_entry && req_grant && rx_l1req;

  // An L1REQ taken in L0 starts the entry as the answering end, so it counts
  // as early in the first cycle of the entry.
  always @(posedge clk) begin
    if (!rst_n) begin
      req_sent        <= 1'b0;
      req_early       <= 1'b0;
      req_crossed     <= 1'b0;
      winner_seen     <= 1'b0;
      ack_received    <= 1'b0;
      nak_due         <= 1'b0;
      clash_last      <= 1'b0;
      coincided       <= 1'b0;
      clash_coincided <= 1'b0;
    end else begin
      req_sent        <= in_entry && sent_now;
      req_early       <= (in_entry && (req_early || (rx_l1req && !sent_now))) || (in_l0 && rx_l1req);
      req_crossed     <= in_entry && (req_crossed || crossing);
      winner_seen     <= in_entry && (winner_seen || (crossing && peer_tie));
      ack_received    <= in_entry && (ack_received || (sent_now && rx_l1ack));
      nak_due         <= clash || (nak_due && in_l0 && !resp_grant);
      clash_last      <= clash;
      coincided       <= in_entry && (coincided || coincidence);
      clash_coincided <= (clash && coincidence) || (clash_coincided && in_l0 && !resp_grant);
    end
  end

  always @(*) begin
    if (started && rst_n) begin
      // TIE_BREAK 1 keeps its own request once it is out
      if (in_entry && cfg_tie_break && sent_now) assert (!ack_grant);

      // after our L1REQ, L1ACK only from TIE_BREAK 0 to a crossed L1REQ
      // with tie-break 1
      if (in_entry && sent_now && ack_grant) assert (!cfg_tie_break && winner_seen);

      // an L1REQ that came first is answered, and ours is never sent
      if (in_entry && req_early) assert (!req_grant);

      // Equal tie-breaks leave L1_ENTRY at once and the next response
      // granted is L1NAK reason 4. Training and DISABLED come first, as a
      // retraining request or fault before the commit point, or ENABLE
      // cleared, may end the entry in that cycle and drop the L1NAK.
      if (clash_last) assert (in_l0 || in_training || in_disabled);
      if (nak_due && resp_grant) assert (nak4_grant);

      // No width block or flit can be pending in L1_ENTRY, so our L1REQ is
      // granted in the cycle it is requested, and no L1REQ of the peer can
      // arrive in between.
      if (in_entry && preq_req && preq_msg[`OLV_F_TYPE] == `OLV_BT_L1REQ) assert (req_grant);
    end
  end

  // an L1REQ in the grant cycle of ours
  always @(*) begin
    if (started && rst_n) begin
      cover (coincidence && cfg_tie_break && !peer_tie);
      cover (in_entry && coincided && ack_grant);
      cover (clash_coincided && in_l0 && nak4_grant);
    end
  end
`endif

  always @(*) begin
    if (started && rst_n) begin
      cover (wake_l1_run && in_training);
      cover (wake_down_run && in_training);
      cover (withdraw_run && in_l0);
      cover (exit_run && exit_target);
      cover (exit_run && in_training);
      cover (late_run && in_training);
      cover (in_training && last_follow && !rx_l0s && rx_check_en);
    end
  end

endmodule
