// Olivares-RPL receive path, for synthesis alone

`include "olv_rpl_defs.vh"

// The receive check, the sequence tracker and the receive buffer, wired as in
// the top, with the signals of the other units at ports. The window and slot
// look-ups then stay inside, so the path from s_flit_data through the CRC
// check to the RAM's write enable is timed as in the whole block.

module olv_rpl_rx_path #(
    parameter NUM_VC   = 2,
    parameter RX_DEPTH = 128
) (
    input wire clk,
    input wire rst_n,

    // Olivares-LPM, receive flits
    input  wire                       s_flit_valid,
    output wire                       s_flit_ready,
    input  wire [`OLV_RPL_FLIT_W-1:0] s_flit_data,
    input  wire                       ll_rx_drop,
    input  wire                       ll_link_up,

    // transaction layer, receive
    output wire                          m_rx_valid,
    input  wire [            NUM_VC-1:0] m_rx_ready,
    output wire [     `OLV_RPL_VC_W-1:0] m_rx_vc,
    output wire [`OLV_RPL_PAYLOAD_W-1:0] m_rx_data,

    // from the other units
    input wire [     `OLV_RPL_STATE_W-1:0] state,
    input wire                             rx_enable,
    input wire                             flush,
    input wire [NUM_VC*`OLV_RPL_CNT_W-1:0] local_size,
    input wire [     `OLV_RPL_TIMER_W-1:0] cfg_nak_timeout,
    input wire                             tx_nak_sent,

    // decoded flit
    output wire                             rx_hdr_ok,
    output wire                             rx_dup,
    output wire [       `OLV_RPL_SEQ_W-1:0] rx_ack,
    output wire                             rx_nak_valid,
    output wire [       `OLV_RPL_SEQ_W-1:0] rx_nak_seq,
    output wire [   `OLV_RPL_NAK_LEN_W-1:0] rx_nak_len,
    output wire                             rx_credit_valid,
    output wire [        `OLV_RPL_VC_W-1:0] rx_credit_vc,
    output wire [       `OLV_RPL_CNT_W-1:0] rx_credit_count,
    output wire                             rx_refresh,
    output wire                             rx_init,
    output wire                             rx_init_seen,
    output wire [NUM_VC*`OLV_RPL_CNT_W-1:0] rx_init_credit,

    // sequence tracker and receive buffer state
    output wire [       `OLV_RPL_SEQ_W-1:0] seq_ack,
    output wire                             nak_valid,
    output wire [       `OLV_RPL_SEQ_W-1:0] nak_seq,
    output wire [   `OLV_RPL_NAK_LEN_W-1:0] nak_len,
    output wire [NUM_VC*`OLV_RPL_CNT_W-1:0] freed,
    output wire                             rxbuf_empty,

    // events
    output wire ev_crc,
    output wire ev_drop,
    output wire ev_proto,
    output wire ev_nak_rx,
    output wire ev_nak_timeout
);

  wire                          rx_write;
  wire [    `OLV_RPL_SEQ_W-1:0] rx_seq;
  wire [     `OLV_RPL_VC_W-1:0] rx_vc;
  wire [   `OLV_RPL_SLOT_W-1:0] rx_slot;
  wire [`OLV_RPL_PAYLOAD_W-1:0] rx_payload;
  wire                          rx_ack_flit;
  wire                          rx_bad;
  wire                          seq_new;
  wire                          seq_dup;
  wire                          slot_busy;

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

endmodule
