// Transmit unit and replay buffer, wired as in the top

`include "olv_rpl_defs.vh"

module olv_rpl_txr_tb #(
    parameter NUM_VC       = 2,
    parameter REPLAY_DEPTH = 128
) (
    input wire clk,
    input wire rst_n,

    // transaction layer
    input  wire                          s_tx_valid,
    output wire                          s_tx_ready,
    input  wire [     `OLV_RPL_VC_W-1:0] s_tx_vc,
    input  wire [`OLV_RPL_PAYLOAD_W-1:0] s_tx_data,

    // Olivares-LPM
    output wire                       m_flit_valid,
    input  wire                       m_flit_ready,
    output wire [`OLV_RPL_FLIT_W-1:0] m_flit_data,
    input  wire                       ll_link_up,
    input  wire                       ll_quiesce_req,
    output wire                       ll_retrain_req,

    // configuration
    input wire [`OLV_RPL_TIMER_W-1:0] cfg_replay_timeout,
    input wire [`OLV_RPL_RETRY_W-1:0] cfg_retry_limit,

    // link control
    input wire                              running,
    input wire                              flush,
    input wire                              init_due,
    input wire                              init_seen,
    input wire [ NUM_VC*`OLV_RPL_CNT_W-1:0] local_size,
    input wire                              ack_due,
    input wire [                NUM_VC-1:0] tx_credit,
    input wire [NUM_VC*`OLV_RPL_SLOT_W-1:0] tx_slot,
    input wire                              hdr_credit_valid,
    input wire [         `OLV_RPL_VC_W-1:0] hdr_credit_vc,
    input wire [        `OLV_RPL_CNT_W-1:0] hdr_credit_count,
    input wire                              hdr_refresh,

    // sequence tracker
    input wire [    `OLV_RPL_SEQ_W-1:0] seq_ack,
    input wire                          nak_valid,
    input wire [    `OLV_RPL_SEQ_W-1:0] nak_seq,
    input wire [`OLV_RPL_NAK_LEN_W-1:0] nak_len,

    // receive check
    input wire                          rx_hdr_ok,
    input wire [    `OLV_RPL_SEQ_W-1:0] rx_ack,
    input wire                          rx_nak_valid,
    input wire [    `OLV_RPL_SEQ_W-1:0] rx_nak_seq,
    input wire [`OLV_RPL_NAK_LEN_W-1:0] rx_nak_len,

    // strobes to the other units
    output wire                       tx_load,
    output wire [`OLV_RPL_TYPE_W-1:0] tx_load_type,
    output wire                       tx_data_load,
    output wire [  `OLV_RPL_VC_W-1:0] tx_data_vc,
    output wire [`OLV_RPL_SLOT_W-1:0] tx_data_slot,
    output wire                       tx_nak_sent,
    output wire                       replay_busy,
    output wire                       replay_empty,
    output wire                       retrain_blocked,
    output wire                       ev_replay,
    output wire                       ev_replay_timer,
    output wire                       ev_retrain,
    output wire                       ev_ack_err
);

  wire [    `OLV_RPL_SEQ_W-1:0] next_seq;
  wire                          window_open;
  wire                          rp_valid;
  wire                          rp_take;
  wire [    `OLV_RPL_SEQ_W-1:0] rp_seq;
  wire [     `OLV_RPL_VC_W-1:0] rp_vc;
  wire [   `OLV_RPL_SLOT_W-1:0] rp_slot;
  wire [`OLV_RPL_PAYLOAD_W-1:0] rp_payload;

  olv_rpl_tx #(
      .NUM_VC(NUM_VC)
  ) u_tx (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_tx_valid      (s_tx_valid),
      .s_tx_ready      (s_tx_ready),
      .s_tx_vc         (s_tx_vc),
      .s_tx_data       (s_tx_data),
      .m_flit_valid    (m_flit_valid),
      .m_flit_ready    (m_flit_ready),
      .m_flit_data     (m_flit_data),
      .running         (running),
      .init_due        (init_due),
      .init_seen       (init_seen),
      .local_size      (local_size),
      .ack_due         (ack_due),
      .tx_credit       (tx_credit),
      .tx_slot         (tx_slot),
      .hdr_credit_valid(hdr_credit_valid),
      .hdr_credit_vc   (hdr_credit_vc),
      .hdr_credit_count(hdr_credit_count),
      .hdr_refresh     (hdr_refresh),
      .seq_ack         (seq_ack),
      .nak_valid       (nak_valid),
      .nak_seq         (nak_seq),
      .nak_len         (nak_len),
      .next_seq        (next_seq),
      .window_open     (window_open),
      .replay_busy     (replay_busy),
      .rp_valid        (rp_valid),
      .rp_seq          (rp_seq),
      .rp_vc           (rp_vc),
      .rp_slot         (rp_slot),
      .rp_payload      (rp_payload),
      .rp_take         (rp_take),
      .tx_load         (tx_load),
      .tx_load_type    (tx_load_type),
      .tx_data_load    (tx_data_load),
      .tx_data_vc      (tx_data_vc),
      .tx_data_slot    (tx_data_slot),
      .tx_nak_sent     (tx_nak_sent)
  );

  olv_rpl_replay #(
      .REPLAY_DEPTH(REPLAY_DEPTH)
  ) u_replay (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_replay_timeout(cfg_replay_timeout),
      .cfg_retry_limit   (cfg_retry_limit),
      .running           (running),
      .flush             (flush),
      .ll_link_up        (ll_link_up),
      .rx_hdr_ok         (rx_hdr_ok),
      .rx_ack            (rx_ack),
      .rx_nak_valid      (rx_nak_valid),
      .rx_nak_seq        (rx_nak_seq),
      .rx_nak_len        (rx_nak_len),
      .tx_data_load      (tx_data_load),
      .tx_data_vc        (tx_data_vc),
      .tx_data_slot      (tx_data_slot),
      .tx_data_payload   (s_tx_data),
      .rp_take           (rp_take),
      .next_seq          (next_seq),
      .window_open       (window_open),
      .replay_busy       (replay_busy),
      .replay_empty      (replay_empty),
      .rp_valid          (rp_valid),
      .rp_seq            (rp_seq),
      .rp_vc             (rp_vc),
      .rp_slot           (rp_slot),
      .rp_payload        (rp_payload),
      .ll_retrain_req    (ll_retrain_req),
      .retrain_blocked   (retrain_blocked),
      .ev_replay         (ev_replay),
      .ev_replay_timer   (ev_replay_timer),
      .ev_retrain        (ev_retrain),
      .ev_ack_err        (ev_ack_err)
  );

endmodule
