// Assertions on the Olivares-RPL transmit unit

`include "olv_rpl_defs.vh"

module olv_rpl_tx_checker #(
    parameter NUM_VC = 2
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          s_tx_valid,
    input logic                          s_tx_ready,
    input logic [     `OLV_RPL_VC_W-1:0] s_tx_vc,
    input logic [`OLV_RPL_PAYLOAD_W-1:0] s_tx_data,
    input logic                          m_flit_valid,
    input logic                          m_flit_ready,
    input logic [   `OLV_RPL_FLIT_W-1:0] m_flit_data,
    input logic                          running,
    input logic                          init_due,
    input logic                          ack_due,
    input logic [            NUM_VC-1:0] tx_credit,
    input logic                          nak_valid,
    input logic [    `OLV_RPL_SEQ_W-1:0] next_seq,
    input logic                          window_open,
    input logic                          replay_busy,
    input logic                          rp_valid,
    input logic [    `OLV_RPL_SEQ_W-1:0] rp_seq,
    input logic                          rp_take,
    input logic                          tx_load,
    input logic [   `OLV_RPL_TYPE_W-1:0] tx_load_type,
    input logic                          tx_data_load,
    input logic [     `OLV_RPL_VC_W-1:0] tx_data_vc,
    input logic [   `OLV_RPL_SLOT_W-1:0] tx_data_slot,
    input logic                          tx_nak_sent
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic can_load;
  logic vc_credit;

  assign can_load  = !m_flit_valid || m_flit_ready;
  assign vc_credit = (s_tx_vc < NUM_VC) && tx_credit[s_tx_vc];

  // LPM handshake
  a_flit_hold :
  assert property (m_flit_valid && !m_flit_ready |=> m_flit_valid && $stable(m_flit_data));

  a_flit_valid_reset :
  assert property (disable iff (1'b0) !rst_n |=> !m_flit_valid);

  a_load_when_free :
  assert property (tx_load |-> can_load);

  a_load_valid :
  assert property (tx_load |=> m_flit_valid);

  a_load_type :
  assert property (tx_load |=> m_flit_data[`OLV_RPL_H_TYPE] == $past(tx_load_type));

  a_no_load_type :
  assert property (!tx_load |-> tx_load_type == `OLV_RPL_T_NONE);

  // transaction-layer ready
  a_ready_running :
  assert property (s_tx_ready |-> running);

  a_ready_credit :
  assert property (s_tx_ready |-> vc_credit);

  a_ready_window :
  assert property (s_tx_ready |-> window_open);

  a_ready_no_replay :
  assert property (s_tx_ready |-> !replay_busy && !init_due);

  a_ready_can_load :
  assert property (s_tx_ready |-> can_load);

  // a payload reaches m_flit_data in the next cycle
  a_data_load :
  assert property (tx_data_load == (s_tx_valid && s_tx_ready));

  a_data_latency :
  assert property (tx_data_load |=> m_flit_valid && m_flit_data[`OLV_RPL_PAYLOAD] == $past(
      s_tx_data
  ) && m_flit_data[`OLV_RPL_H_SEQ] == $past(
      next_seq
  ) && m_flit_data[`OLV_RPL_H_VC] == $past(
      tx_data_vc
  ) && m_flit_data[`OLV_RPL_H_SLOT] == $past(
      tx_data_slot
  ));

  // source priority
  a_init_first :
  assert property (init_due && can_load |-> tx_load && tx_load_type == `OLV_RPL_T_INIT);

  a_replay_second :
  assert property (rp_valid && !init_due && can_load |-> rp_take);

  a_take_presented :
  assert property (rp_take |-> rp_valid && tx_load && tx_load_type == `OLV_RPL_T_DATA);

  a_replay_seq :
  assert property (rp_take |=> m_flit_data[`OLV_RPL_H_SEQ] == $past(rp_seq));

  a_ack_last :
  assert property (tx_load && tx_load_type == `OLV_RPL_T_ACK |-> ack_due && !rp_valid && !tx_data_load);

  a_nak_sent :
  assert property (tx_nak_sent == (nak_valid && tx_load && tx_load_type != `OLV_RPL_T_INIT));

  c_replay_load :
  cover property (rp_take);

  c_data_after_stall :
  cover property (m_flit_valid && !m_flit_ready && s_tx_valid ##1 tx_data_load);

  c_ack_load :
  cover property (tx_load && tx_load_type == `OLV_RPL_T_ACK);

  c_init_load :
  cover property (tx_load && tx_load_type == `OLV_RPL_T_INIT);

endmodule

bind olv_rpl_tx olv_rpl_tx_checker #(
    .NUM_VC(NUM_VC)
) u_tx_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .s_tx_valid  (s_tx_valid),
    .s_tx_ready  (s_tx_ready),
    .s_tx_vc     (s_tx_vc),
    .s_tx_data   (s_tx_data),
    .m_flit_valid(m_flit_valid),
    .m_flit_ready(m_flit_ready),
    .m_flit_data (m_flit_data),
    .running     (running),
    .init_due    (init_due),
    .ack_due     (ack_due),
    .tx_credit   (tx_credit),
    .nak_valid   (nak_valid),
    .next_seq    (next_seq),
    .window_open (window_open),
    .replay_busy (replay_busy),
    .rp_valid    (rp_valid),
    .rp_seq      (rp_seq),
    .rp_take     (rp_take),
    .tx_load     (tx_load),
    .tx_load_type(tx_load_type),
    .tx_data_load(tx_data_load),
    .tx_data_vc  (tx_data_vc),
    .tx_data_slot(tx_data_slot),
    .tx_nak_sent (tx_nak_sent)
);
