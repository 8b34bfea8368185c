// Olivares-RPL flit CRC, selective replay and credit layer, one port

`include "olv_rpl_defs.vh"

module olv_rpl #(
    parameter NUM_VC       = 2,
    parameter REPLAY_DEPTH = 128,
    parameter RX_DEPTH     = 128
) (
    input wire clk,
    input wire rst_n,

    // transaction layer, transmit
    input  wire                          s_tx_valid,
    output wire                          s_tx_ready,
    input  wire [     `OLV_RPL_VC_W-1:0] s_tx_vc,
    input  wire [`OLV_RPL_PAYLOAD_W-1:0] s_tx_data,
    output wire [            NUM_VC-1:0] tx_credit,
    output wire [            NUM_VC-1:0] tx_credit_two,

    // transaction layer, receive
    output wire                          m_rx_valid,
    input  wire [            NUM_VC-1:0] m_rx_ready,
    output wire [     `OLV_RPL_VC_W-1:0] m_rx_vc,
    output wire [`OLV_RPL_PAYLOAD_W-1:0] m_rx_data,
    output wire                          tl_up,
    output wire                          tl_flushed,

    // Olivares-LPM, transmit flits
    output wire                       m_flit_valid,
    input  wire                       m_flit_ready,
    output wire [`OLV_RPL_FLIT_W-1:0] m_flit_data,

    // Olivares-LPM, receive flits
    input  wire                       s_flit_valid,
    output wire                       s_flit_ready,
    input  wire [`OLV_RPL_FLIT_W-1:0] s_flit_data,

    // Olivares-LPM, control
    input  wire ll_quiesce_req,
    output wire ll_quiesce_ack,
    output wire ll_retrain_req,
    input  wire ll_link_up,
    input  wire ll_rx_drop,

    // APB3 registers
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [11:0] s_apb_paddr,
    input  wire [31:0] s_apb_pwdata,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pready,
    output wire        s_apb_pslverr,
    output wire        irq
);

  localparam SEQ_W = `OLV_RPL_SEQ_W;
  localparam VC_W = `OLV_RPL_VC_W;
  localparam SLOT_W = `OLV_RPL_SLOT_W;
  localparam CNT_W = `OLV_RPL_CNT_W;
  localparam NAK_LEN_W = `OLV_RPL_NAK_LEN_W;
  localparam PAYLOAD_W = `OLV_RPL_PAYLOAD_W;
  localparam TIMER_W = `OLV_RPL_TIMER_W;
  localparam NUM_CNT = `OLV_RPL_NUM_CNT;

  // configuration
  wire                            cfg_enable;
  wire                            cfg_split_ok;
  wire [        NUM_VC*CNT_W-1:0] cfg_credit;
  wire [`OLV_RPL_ACK_DELAY_W-1:0] cfg_ack_delay;
  wire [             TIMER_W-1:0] cfg_replay_timeout;
  wire [             TIMER_W-1:0] cfg_nak_timeout;
  wire [             TIMER_W-1:0] cfg_refresh_timeout;
  wire [             TIMER_W-1:0] cfg_init_interval;
  wire [    `OLV_RPL_RETRY_W-1:0] cfg_retry_limit;

  // layer state
  wire [    `OLV_RPL_STATE_W-1:0] state;
  wire                            running;
  wire                            rx_enable;
  wire                            flush;
  wire                            peer_init_seen;
  wire [        NUM_VC*CNT_W-1:0] local_size;

  // transmit scheduling
  wire [       NUM_VC*SLOT_W-1:0] tx_slot;
  wire                            init_due;
  wire                            ack_due;
  wire                            hdr_credit_valid;
  wire [                VC_W-1:0] hdr_credit_vc;
  wire [               CNT_W-1:0] hdr_credit_count;
  wire                            hdr_refresh;
  wire                            tx_load;
  wire [     `OLV_RPL_TYPE_W-1:0] tx_load_type;
  wire                            tx_data_load;
  wire [                VC_W-1:0] tx_data_vc;
  wire [              SLOT_W-1:0] tx_data_slot;
  wire                            tx_nak_sent;

  // replay buffer
  wire [               SEQ_W-1:0] next_seq;
  wire                            window_open;
  wire                            replay_busy;
  wire                            replay_empty;
  wire                            retrain_blocked;
  wire                            rp_valid;
  wire                            rp_take;
  wire [               SEQ_W-1:0] rp_seq;
  wire [                VC_W-1:0] rp_vc;
  wire [              SLOT_W-1:0] rp_slot;
  wire [           PAYLOAD_W-1:0] rp_payload;

  // received flit, decoded in the cycle it is presented
  wire                            rx_write;
  wire [               SEQ_W-1:0] rx_seq;
  wire [                VC_W-1:0] rx_vc;
  wire [              SLOT_W-1:0] rx_slot;
  wire [           PAYLOAD_W-1:0] rx_payload;
  wire                            rx_hdr_ok;
  wire                            rx_ack_flit;
  wire                            rx_dup;
  wire                            rx_bad;
  wire [               SEQ_W-1:0] rx_ack;
  wire                            rx_nak_valid;
  wire [               SEQ_W-1:0] rx_nak_seq;
  wire [           NAK_LEN_W-1:0] rx_nak_len;
  wire                            rx_credit_valid;
  wire [                VC_W-1:0] rx_credit_vc;
  wire [               CNT_W-1:0] rx_credit_count;
  wire                            rx_refresh;
  wire                            rx_init;
  wire                            rx_init_seen;
  wire [        NUM_VC*CNT_W-1:0] rx_init_credit;

  // window and slot look-ups for the received flit
  wire                            seq_new;
  wire                            seq_dup;
  wire                            slot_busy;

  // sequence tracker
  wire [               SEQ_W-1:0] seq_ack;
  wire                            nak_valid;
  wire [               SEQ_W-1:0] nak_seq;
  wire [           NAK_LEN_W-1:0] nak_len;

  // receive buffer
  wire [        NUM_VC*CNT_W-1:0] freed;
  wire                            rxbuf_empty;

  // events
  wire                            ev_up;
  wire                            ev_flush;
  wire                            ev_refresh;
  wire                            ev_credit_err;
  wire                            ev_crc;
  wire                            ev_drop;
  wire                            ev_proto;
  wire                            ev_nak_rx;
  wire                            ev_replay;
  wire                            ev_replay_timer;
  wire                            ev_retrain;
  wire                            ev_ack_err;
  wire                            ev_nak_timeout;
  wire [             NUM_CNT-1:0] events;

  // registers
  olv_rpl_regs #(
      .NUM_VC      (NUM_VC),
      .REPLAY_DEPTH(REPLAY_DEPTH),
      .RX_DEPTH    (RX_DEPTH)
  ) u_regs (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_apb_psel         (s_apb_psel),
      .s_apb_penable      (s_apb_penable),
      .s_apb_pwrite       (s_apb_pwrite),
      .s_apb_paddr        (s_apb_paddr),
      .s_apb_pwdata       (s_apb_pwdata),
      .s_apb_prdata       (s_apb_prdata),
      .s_apb_pready       (s_apb_pready),
      .s_apb_pslverr      (s_apb_pslverr),
      .irq                (irq),
      .cfg_enable         (cfg_enable),
      .cfg_split_ok       (cfg_split_ok),
      .cfg_credit         (cfg_credit),
      .cfg_ack_delay      (cfg_ack_delay),
      .cfg_replay_timeout (cfg_replay_timeout),
      .cfg_nak_timeout    (cfg_nak_timeout),
      .cfg_refresh_timeout(cfg_refresh_timeout),
      .cfg_init_interval  (cfg_init_interval),
      .cfg_retry_limit    (cfg_retry_limit),
      .state              (state),
      .peer_init_seen     (peer_init_seen),
      .retrain_blocked    (retrain_blocked),
      .replay_busy        (replay_busy),
      .ev_up              (ev_up),
      .events             (events)
  );

  // link control
  olv_rpl_link #(
      .NUM_VC(NUM_VC)
  ) u_link (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_enable         (cfg_enable),
      .cfg_split_ok       (cfg_split_ok),
      .cfg_credit         (cfg_credit),
      .cfg_ack_delay      (cfg_ack_delay),
      .cfg_init_interval  (cfg_init_interval),
      .cfg_refresh_timeout(cfg_refresh_timeout),
      .ll_link_up         (ll_link_up),
      .ll_quiesce_req     (ll_quiesce_req),
      .ll_quiesce_ack     (ll_quiesce_ack),
      .tl_up              (tl_up),
      .tl_flushed         (tl_flushed),
      .state              (state),
      .running            (running),
      .rx_enable          (rx_enable),
      .flush              (flush),
      .peer_init_seen     (peer_init_seen),
      .local_size         (local_size),
      .tx_credit          (tx_credit),
      .tx_credit_two      (tx_credit_two),
      .tx_slot            (tx_slot),
      .init_due           (init_due),
      .ack_due            (ack_due),
      .hdr_credit_valid   (hdr_credit_valid),
      .hdr_credit_vc      (hdr_credit_vc),
      .hdr_credit_count   (hdr_credit_count),
      .hdr_refresh        (hdr_refresh),
      .rx_init            (rx_init),
      .rx_init_seen       (rx_init_seen),
      .rx_init_credit     (rx_init_credit),
      .rx_hdr_ok          (rx_hdr_ok),
      .rx_credit_valid    (rx_credit_valid),
      .rx_credit_vc       (rx_credit_vc),
      .rx_credit_count    (rx_credit_count),
      .rx_refresh         (rx_refresh),
      .rx_dup             (rx_dup),
      .tx_load            (tx_load),
      .tx_load_type       (tx_load_type),
      .tx_data_load       (tx_data_load),
      .tx_data_vc         (tx_data_vc),
      .tx_valid           (s_tx_valid),
      .tx_taken           (s_tx_valid & s_tx_ready),
      .out_valid          (m_flit_valid),
      .out_type           (m_flit_data[`OLV_RPL_H_TYPE]),
      .seq_ack            (seq_ack),
      .nak_valid          (nak_valid),
      .replay_empty       (replay_empty),
      .rxbuf_empty        (rxbuf_empty),
      .freed              (freed),
      .ev_up              (ev_up),
      .ev_flush           (ev_flush),
      .ev_refresh         (ev_refresh),
      .ev_credit_err      (ev_credit_err)
  );

  // transmit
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
      .init_seen       (peer_init_seen),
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

  // replay buffer and scheduler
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

  // receive check
  olv_rpl_rx #(
      .NUM_VC(NUM_VC)
  ) u_rx (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_flit_valid   (s_flit_valid),
      .s_flit_ready   (s_flit_ready),
      .s_flit_data    (s_flit_data),
      .ll_rx_drop     (ll_rx_drop),
      .state          (state),
      .rx_enable      (rx_enable),
      .local_size     (local_size),
      .seq_new        (seq_new),
      .seq_dup        (seq_dup),
      .slot_busy      (slot_busy),
      .rx_write       (rx_write),
      .rx_seq         (rx_seq),
      .rx_vc          (rx_vc),
      .rx_slot        (rx_slot),
      .rx_payload     (rx_payload),
      .rx_hdr_ok      (rx_hdr_ok),
      .rx_ack_flit    (rx_ack_flit),
      .rx_dup         (rx_dup),
      .rx_bad         (rx_bad),
      .rx_ack         (rx_ack),
      .rx_nak_valid   (rx_nak_valid),
      .rx_nak_seq     (rx_nak_seq),
      .rx_nak_len     (rx_nak_len),
      .rx_credit_valid(rx_credit_valid),
      .rx_credit_vc   (rx_credit_vc),
      .rx_credit_count(rx_credit_count),
      .rx_refresh     (rx_refresh),
      .rx_init        (rx_init),
      .rx_init_seen   (rx_init_seen),
      .rx_init_credit (rx_init_credit),
      .ev_crc         (ev_crc),
      .ev_drop        (ev_drop),
      .ev_proto       (ev_proto),
      .ev_nak_rx      (ev_nak_rx)
  );

  // sequence tracker
  olv_rpl_seq u_seq (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_nak_timeout(cfg_nak_timeout),
      .flush          (flush),
      .ll_link_up     (ll_link_up),
      .rx_seq         (rx_seq),
      .seq_new        (seq_new),
      .seq_dup        (seq_dup),
      .rx_write       (rx_write),
      .rx_ack_flit    (rx_ack_flit),
      .rx_bad         (rx_bad),
      .tx_nak_sent    (tx_nak_sent),
      .seq_ack        (seq_ack),
      .nak_valid      (nak_valid),
      .nak_seq        (nak_seq),
      .nak_len        (nak_len),
      .ev_nak_timeout (ev_nak_timeout)
  );

  // receive buffer
  olv_rpl_rxbuf #(
      .NUM_VC  (NUM_VC),
      .RX_DEPTH(RX_DEPTH)
  ) u_rxbuf (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .local_size (local_size),
      .rx_write   (rx_write),
      .rx_vc      (rx_vc),
      .rx_slot    (rx_slot),
      .rx_payload (rx_payload),
      .slot_busy  (slot_busy),
      .m_rx_valid (m_rx_valid),
      .m_rx_ready (m_rx_ready),
      .m_rx_vc    (m_rx_vc),
      .m_rx_data  (m_rx_data),
      .freed      (freed),
      .rxbuf_empty(rxbuf_empty)
  );

  // event counters
  assign events[`OLV_RPL_E_CRC]          = ev_crc;
  assign events[`OLV_RPL_E_DROP]         = ev_drop;
  assign events[`OLV_RPL_E_DUP]          = rx_dup;
  assign events[`OLV_RPL_E_NAK_TX]       = tx_nak_sent;
  assign events[`OLV_RPL_E_NAK_RX]       = ev_nak_rx;
  assign events[`OLV_RPL_E_REPLAY]       = ev_replay;
  assign events[`OLV_RPL_E_REPLAY_TIMER] = ev_replay_timer;
  assign events[`OLV_RPL_E_PROTO]        = ev_proto | ev_ack_err | ev_credit_err;
  assign events[`OLV_RPL_E_FLUSH]        = ev_flush;
  assign events[`OLV_RPL_E_RETRAIN]      = ev_retrain;
  assign events[`OLV_RPL_E_NAK_TIMEOUT]  = ev_nak_timeout;
  assign events[`OLV_RPL_E_REFRESH]      = ev_refresh;

endmodule
