// Olivares-LPM link power management controller, one x8 port

`include "olv_lpm_defs.vh"

module olv_lpm #(
    parameter LANE_W        = 320,
    parameter HAS_L0S       = 1,
    parameter HAS_X2        = 1,
    parameter HAS_RESIDENCY = 1
) (
    input wire clk,
    input wire rst_n,

    // link layer, transmit flits
    input  wire                             s_tx_valid,
    output wire                             s_tx_ready,
    input  wire [`OLV_NUM_LANES*LANE_W-1:0] s_tx_data,

    // link layer, receive flits
    output wire                             m_rx_valid,
    input  wire                             m_rx_ready,
    output wire [`OLV_NUM_LANES*LANE_W-1:0] m_rx_data,

    // link layer, control
    output wire ll_quiesce_req,
    input  wire ll_quiesce_ack,
    input  wire ll_retrain_req,
    output wire ll_link_up,
    output wire ll_rx_drop,
    output wire irq,

    // PHY, transmit lanes
    output wire [`OLV_NUM_LANES*LANE_W-1:0] phy_tx_data,
    output wire [       `OLV_NUM_LANES-1:0] phy_tx_ctrl,
    output wire [       `OLV_NUM_LANES-1:0] phy_tx_eidle,
    output wire [     2*`OLV_NUM_LANES-1:0] phy_tx_pstate_req,
    input  wire [     2*`OLV_NUM_LANES-1:0] phy_tx_pstate,

    // PHY, receive lanes
    input  wire [`OLV_NUM_LANES*LANE_W-1:0] phy_rx_data,
    input  wire [       `OLV_NUM_LANES-1:0] phy_rx_ctrl,
    input  wire [       `OLV_NUM_LANES-1:0] phy_rx_lock,
    input  wire [       `OLV_NUM_LANES-1:0] phy_rx_eidle,
    output wire [     2*`OLV_NUM_LANES-1:0] phy_rx_pstate_req,
    input  wire [     2*`OLV_NUM_LANES-1:0] phy_rx_pstate,

    // APB3 registers
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [11:0] s_apb_paddr,
    input  wire [31:0] s_apb_pwdata,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pready,
    output wire        s_apb_pslverr
);

  localparam NUM_LANES = `OLV_NUM_LANES;
  localparam MSG_W = `OLV_MSG_W;
  localparam NUM_SRC = `OLV_NUM_SRC;

  // register fields
  wire                     cfg_enable;
  wire                     cfg_l0s_en;
  wire                     cfg_l1_en;
  wire                     cfg_tie_break;
  wire [              1:0] cfg_target_width;
  wire                     cfg_target_write;
  wire                     cfg_retrain_req;
  wire                     cfg_wake_req;
  wire [             11:0] cfg_l0s_idle;
  wire [             18:0] cfg_l1_idle;
  wire [              7:0] cfg_fts_count;
  wire [             11:0] cfg_l0s_exit_timeout;
  wire [             15:0] cfg_lock_timeout;
  wire [             15:0] cfg_cfg_timeout;
  wire [              3:0] cfg_cfg_count;
  wire [             11:0] cfg_resp_timeout;
  wire [              2:0] cfg_retry_count;
  wire [             15:0] cfg_upshift_timeout;
  wire [             15:0] cfg_marker_deadline;
  wire [             15:0] cfg_l1_hs_timeout;

  // link state and widths
  wire [              2:0] link_state;
  wire [              1:0] tx_width;
  wire [              1:0] rx_width;
  wire [              1:0] tx_l0s_state;
  wire                     rx_l0s;

  // injector requests
  wire [      NUM_SRC-1:0] src_req;
  wire [NUM_SRC*MSG_W-1:0] src_msg;
  wire [      NUM_SRC-1:0] src_grant;

  // transmit control
  wire                     tx_flit_en;
  wire                     tx_ctrl_en;
  wire [    NUM_LANES-1:0] tx_lane_on;
  wire                     tx_width_load;
  wire [              1:0] tx_width_value;
  wire                     tx_flit_busy;
  wire                     tx_req_pending;

  // receive events and status
  wire                     rx_msg_valid;
  wire [        MSG_W-1:0] rx_msg;
  wire                     rx_data_slot;
  wire                     rx_ctrl_reject;
  wire [    NUM_LANES-1:0] rx_lane_train;
  wire [              1:0] rx_train_found;
  wire                     rx_train_epoch;
  wire                     rx_peer_train;
  wire                     rx_exit_done;
  wire                     rx_fault;
  wire                     rx_drop;
  wire                     rx_check_en;
  wire                     rx_peer_idle;

  // deskew requests
  wire                     dsk_train_req;
  wire [              1:0] dsk_train_width;
  wire                     dsk_up_req;
  wire [              1:0] dsk_up_width;
  wire                     dsk_done;
  wire                     dsk_fit;

  // marker arming
  wire                     rx_arm;
  wire [              1:0] rx_arm_width;
  wire [              1:0] rx_arm_tag;
  wire                     rx_disarm;
  wire                     rx_armed;
  wire                     rx_marker_seen;

  // training
  wire                     train_start;
  wire                     train_busy;
  wire                     train_done;
  wire                     train_fail;
  wire                     peer_l0s_cap;
  wire                     peer_x2_cap;

  // width negotiation
  wire [    NUM_LANES-1:0] width_tx_wake;
  wire [    NUM_LANES-1:0] width_rx_wake;
  wire                     width_busy;
  wire [              3:0] width_result;
  wire                     l1_eidle_due;

  // receive lanes locked and in P0
  wire [    NUM_LANES-1:0] rx_lane_lock;

  // activity and timers
  wire                     tx_busy;
  wire                     rx_busy;
  wire                     act_tx_l0s_expire;
  wire                     act_l1_expire;
  wire                     act_tx_exit_expire;
  wire                     act_rx_exit_expire;
  wire                     tx_tmr_exit_run;
  wire                     rx_tmr_exit_run;

  // events
  wire                     ev_link_up;
  wire                     ev_link_down;
  wire                     ev_retrain;
  wire                     ev_l1_enter;
  wire                     ev_l1_exit;
  wire                     ev_l1_abandon;
  wire                     ev_width_done;
  wire                     ev_width_fail;
  wire                     ev_marker_deadline;

  // link layer status
  // The link state follows a clear of ENABLE one cycle after the register
  // does, so the register also takes the link down at once.
  assign ll_link_up = (link_state == `OLV_LINK_L0) & cfg_enable;
  assign ll_rx_drop = rx_drop;

  // activity seen by the idle timers
  assign tx_busy = s_tx_valid | tx_flit_busy | tx_req_pending;
  assign rx_busy = rx_data_slot | (rx_msg_valid & (rx_msg[`OLV_F_TYPE] != `OLV_BT_IDLE));

  olv_lpm_regs #(
      .LANE_W       (LANE_W),
      .HAS_L0S      (HAS_L0S),
      .HAS_X2       (HAS_X2),
      .HAS_RESIDENCY(HAS_RESIDENCY)
  ) u_regs (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_apb_psel          (s_apb_psel),
      .s_apb_penable       (s_apb_penable),
      .s_apb_pwrite        (s_apb_pwrite),
      .s_apb_paddr         (s_apb_paddr),
      .s_apb_pwdata        (s_apb_pwdata),
      .s_apb_prdata        (s_apb_prdata),
      .s_apb_pready        (s_apb_pready),
      .s_apb_pslverr       (s_apb_pslverr),
      .cfg_enable          (cfg_enable),
      .cfg_l0s_en          (cfg_l0s_en),
      .cfg_l1_en           (cfg_l1_en),
      .cfg_tie_break       (cfg_tie_break),
      .cfg_target_width    (cfg_target_width),
      .cfg_target_write    (cfg_target_write),
      .cfg_retrain_req     (cfg_retrain_req),
      .cfg_wake_req        (cfg_wake_req),
      .cfg_l0s_idle        (cfg_l0s_idle),
      .cfg_l1_idle         (cfg_l1_idle),
      .cfg_fts_count       (cfg_fts_count),
      .cfg_l0s_exit_timeout(cfg_l0s_exit_timeout),
      .cfg_lock_timeout    (cfg_lock_timeout),
      .cfg_cfg_timeout     (cfg_cfg_timeout),
      .cfg_cfg_count       (cfg_cfg_count),
      .cfg_resp_timeout    (cfg_resp_timeout),
      .cfg_retry_count     (cfg_retry_count),
      .cfg_upshift_timeout (cfg_upshift_timeout),
      .cfg_marker_deadline (cfg_marker_deadline),
      .cfg_l1_hs_timeout   (cfg_l1_hs_timeout),
      .sts_link_state      (link_state),
      .sts_tx_width        (tx_width),
      .sts_rx_width        (rx_width),
      .sts_tx_l0s          (tx_l0s_state),
      .sts_rx_l0s          (rx_l0s),
      .sts_width_busy      (width_busy),
      .sts_width_result    (width_result),
      .sts_rx_armed        (rx_armed),
      .sts_peer_l0s_cap    (peer_l0s_cap),
      .sts_peer_x2_cap     (peer_x2_cap),
      .sts_rx_lock         (phy_rx_lock),
      .sts_rx_eidle        (phy_rx_eidle),
      .sts_tx_pstate       (phy_tx_pstate),
      .sts_rx_pstate       (phy_rx_pstate),
      .ev_link_up          (ev_link_up),
      .ev_link_down        (ev_link_down),
      .ev_retrain          (ev_retrain),
      .ev_l1_enter         (ev_l1_enter),
      .ev_l1_exit          (ev_l1_exit),
      .ev_l1_abandon       (ev_l1_abandon),
      .ev_width_done       (ev_width_done),
      .ev_width_fail       (ev_width_fail),
      .ev_marker_deadline  (ev_marker_deadline),
      .ev_drop             (rx_drop),
      .ev_ctrl_reject      (rx_ctrl_reject),
      .irq                 (irq)
  );

  olv_lpm_activity u_activity (
      .clk                 (clk),
      .rst_n               (rst_n),
      .link_state          (link_state),
      .tx_l0s_state        (tx_l0s_state),
      .tx_busy             (tx_busy),
      .rx_busy             (rx_busy),
      .cfg_l0s_idle        (cfg_l0s_idle),
      .cfg_l1_idle         (cfg_l1_idle),
      .cfg_l0s_exit_timeout(cfg_l0s_exit_timeout),
      .tx_tmr_exit_run     (tx_tmr_exit_run),
      .rx_tmr_exit_run     (rx_tmr_exit_run),
      .act_tx_l0s_expire   (act_tx_l0s_expire),
      .act_l1_expire       (act_l1_expire),
      .act_tx_exit_expire  (act_tx_exit_expire),
      .act_rx_exit_expire  (act_rx_exit_expire)
  );

  olv_lpm_power #(
      .HAS_L0S(HAS_L0S)
  ) u_power (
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
      .preq_req          (src_req[`OLV_SRC_PREQ]),
      .preq_msg          (src_msg[`OLV_SRC_PREQ*MSG_W+:MSG_W]),
      .preq_grant        (src_grant[`OLV_SRC_PREQ]),
      .presp_req         (src_req[`OLV_SRC_PRESP]),
      .presp_msg         (src_msg[`OLV_SRC_PRESP*MSG_W+:MSG_W]),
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

  olv_lpm_retrain #(
      .HAS_L0S(HAS_L0S),
      .HAS_X2 (HAS_X2)
  ) u_retrain (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_lock_timeout(cfg_lock_timeout),
      .cfg_cfg_timeout (cfg_cfg_timeout),
      .cfg_cfg_count   (cfg_cfg_count),
      .cfg_tie_break   (cfg_tie_break),
      .link_state      (link_state),
      .train_start     (train_start),
      .train_busy      (train_busy),
      .train_done      (train_done),
      .train_fail      (train_fail),
      .peer_l0s_cap    (peer_l0s_cap),
      .peer_x2_cap     (peer_x2_cap),
      .phy_rx_lock     (rx_lane_lock),
      .rx_lane_train   (rx_lane_train),
      .rx_train_found  (rx_train_found),
      .rx_train_epoch  (rx_train_epoch),
      .rx_msg_valid    (rx_msg_valid),
      .rx_msg          (rx_msg),
      .rx_data_slot    (rx_data_slot),
      .dsk_train_req   (dsk_train_req),
      .dsk_train_width (dsk_train_width),
      .dsk_done        (dsk_done),
      .dsk_fit         (dsk_fit),
      .train_req       (src_req[`OLV_SRC_TRAIN]),
      .train_msg       (src_msg[`OLV_SRC_TRAIN*MSG_W+:MSG_W]),
      .train_grant     (src_grant[`OLV_SRC_TRAIN]),
      .tx_width_load   (tx_width_load),
      .tx_width_value  (tx_width_value)
  );

  olv_lpm_width #(
      .HAS_X2(HAS_X2)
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
      .phy_rx_lock        (rx_lane_lock),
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
      .marker_req         (src_req[`OLV_SRC_MARKER]),
      .marker_msg         (src_msg[`OLV_SRC_MARKER*MSG_W+:MSG_W]),
      .marker_grant       (src_grant[`OLV_SRC_MARKER]),
      .wresp_req          (src_req[`OLV_SRC_WRESP]),
      .wresp_msg          (src_msg[`OLV_SRC_WRESP*MSG_W+:MSG_W]),
      .wresp_grant        (src_grant[`OLV_SRC_WRESP]),
      .wreq_req           (src_req[`OLV_SRC_WREQ]),
      .wreq_msg           (src_msg[`OLV_SRC_WREQ*MSG_W+:MSG_W]),
      .wreq_grant         (src_grant[`OLV_SRC_WREQ]),
      .width_tx_wake      (width_tx_wake),
      .width_rx_wake      (width_rx_wake),
      .width_busy         (width_busy),
      .width_result       (width_result),
      .ev_width_done      (ev_width_done),
      .ev_width_fail      (ev_width_fail),
      .ev_marker_deadline (ev_marker_deadline)
  );

  olv_lpm_tx #(
      .LANE_W(LANE_W),
      .HAS_X2(HAS_X2)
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

  olv_lpm_rx #(
      .LANE_W(LANE_W),
      .HAS_X2(HAS_X2)
  ) u_rx (
      .clk            (clk),
      .rst_n          (rst_n),
      .phy_rx_data    (phy_rx_data),
      .phy_rx_ctrl    (phy_rx_ctrl),
      .phy_rx_lock    (phy_rx_lock),
      .phy_rx_eidle   (phy_rx_eidle),
      .phy_rx_pstate  (phy_rx_pstate),
      .rx_lane_lock   (rx_lane_lock),
      .m_rx_valid     (m_rx_valid),
      .m_rx_ready     (m_rx_ready),
      .m_rx_data      (m_rx_data),
      .link_state     (link_state),
      .rx_check_en    (rx_check_en),
      .rx_peer_idle   (rx_peer_idle),
      .dsk_train_req  (dsk_train_req),
      .dsk_train_width(dsk_train_width),
      .dsk_up_req     (dsk_up_req),
      .dsk_up_width   (dsk_up_width),
      .dsk_done       (dsk_done),
      .dsk_fit        (dsk_fit),
      .rx_arm         (rx_arm),
      .rx_arm_width   (rx_arm_width),
      .rx_arm_tag     (rx_arm_tag),
      .rx_disarm      (rx_disarm),
      .rx_armed       (rx_armed),
      .rx_marker_seen (rx_marker_seen),
      .rx_width       (rx_width),
      .rx_msg_valid   (rx_msg_valid),
      .rx_msg         (rx_msg),
      .rx_data_slot   (rx_data_slot),
      .rx_ctrl_reject (rx_ctrl_reject),
      .rx_lane_train  (rx_lane_train),
      .rx_train_found (rx_train_found),
      .rx_train_epoch (rx_train_epoch),
      .rx_peer_train  (rx_peer_train),
      .rx_exit_done   (rx_exit_done),
      .rx_fault       (rx_fault),
      .rx_drop        (rx_drop)
  );

endmodule
