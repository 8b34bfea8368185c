// Assertions on the receive check

`include "olv_rpl_defs.vh"

module olv_rpl_rx_checker #(
    parameter NUM_VC = 2
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        s_flit_valid,
    input logic                        s_flit_ready,
    input logic                        ll_rx_drop,
    input logic [`OLV_RPL_STATE_W-1:0] state,
    input logic                        rx_enable,
    input logic                        crc_ok,
    input logic                        rx_write,
    input logic [   `OLV_RPL_VC_W-1:0] rx_vc,
    input logic                        rx_hdr_ok,
    input logic                        rx_ack_flit,
    input logic                        rx_dup,
    input logic                        rx_bad,
    input logic                        rx_init,
    input logic                        ev_crc,
    input logic                        ev_drop,
    input logic                        ev_proto,
    input logic                        ev_nak_rx
);

  logic disabled;
  logic any_strobe;

  default clocking cb @(posedge clk);
  endclocking

  // Flops start with random values in simulation, so the checks wait for the
  // first clock edge in reset. The flag has a declared initial value.
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  default disable iff (!rst_n || !reset_seen);

  assign disabled = (state == `OLV_RPL_ST_DISABLED);
  assign any_strobe = rx_write || rx_hdr_ok || rx_ack_flit || rx_dup || rx_bad || rx_init ||
      ev_crc || ev_drop || ev_proto || ev_nak_rx;

  // ready
  a_ready_low_after_reset :
  assert property ($past(!rst_n) |-> !s_flit_ready);

  a_ready_stays :
  assert property (s_flit_ready |=> s_flit_ready);

  // classification
  a_corrupt_no_write :
  assert property (ev_crc |-> !rx_write && !rx_hdr_ok && !rx_init && !ev_proto);

  a_write_good :
  assert property (rx_write |-> rx_enable && crc_ok && s_flit_valid && s_flit_ready);

  // the receive buffer relies on this, and a planted-fault proof assumes it
  assert property (rx_write |-> rx_vc < NUM_VC);

  a_one_class :
  assert property ($onehot0({rx_write, rx_dup, ev_proto}));

  a_hdr_ok :
  assert property (rx_hdr_ok == (rx_write || rx_dup || rx_ack_flit));

  a_flit_taken :
  assert property (rx_hdr_ok || rx_init || ev_crc || ev_proto |-> s_flit_valid && s_flit_ready);

  a_bad_cause :
  assert property (rx_bad == (rx_enable && (ev_crc || ev_drop)));

  a_drop_counted :
  assert property (ll_rx_drop && !disabled |-> ev_drop);

  a_disabled_quiet :
  assert property (disabled |-> !any_strobe);

  c_write :
  cover property (rx_write);

  c_dup :
  cover property (rx_dup);

  c_proto :
  cover property (ev_proto);

  c_bad_crc :
  cover property (rx_bad && ev_crc);

  c_drop_with_write :
  cover property (ev_drop && rx_write);

endmodule

bind olv_rpl_rx olv_rpl_rx_checker #(
    .NUM_VC(NUM_VC)
) u_rx_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .s_flit_valid(s_flit_valid),
    .s_flit_ready(s_flit_ready),
    .ll_rx_drop  (ll_rx_drop),
    .state       (state),
    .rx_enable   (rx_enable),
    .crc_ok      (crc_ok),
    .rx_write    (rx_write),
    .rx_vc       (rx_vc),
    .rx_hdr_ok   (rx_hdr_ok),
    .rx_ack_flit (rx_ack_flit),
    .rx_dup      (rx_dup),
    .rx_bad      (rx_bad),
    .rx_init     (rx_init),
    .ev_crc      (ev_crc),
    .ev_drop     (ev_drop),
    .ev_proto    (ev_proto),
    .ev_nak_rx   (ev_nak_rx)
);
