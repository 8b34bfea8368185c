// Port rules of one Olivares-RPL instance

`include "olv_rpl_defs.vh"

module olv_rpl_checker #(
    parameter NUM_VC = 2
) (
    input logic clk,
    input logic rst_n,

    // transaction layer
    input logic                          s_tx_valid,
    input logic                          s_tx_ready,
    input logic [     `OLV_RPL_VC_W-1:0] s_tx_vc,
    input logic [`OLV_RPL_PAYLOAD_W-1:0] s_tx_data,
    input logic [            NUM_VC-1:0] tx_credit,
    input logic                          m_rx_valid,
    input logic [            NUM_VC-1:0] m_rx_ready,
    input logic [     `OLV_RPL_VC_W-1:0] m_rx_vc,
    input logic [`OLV_RPL_PAYLOAD_W-1:0] m_rx_data,
    input logic                          tl_up,
    input logic                          tl_flushed,

    // Olivares-LPM
    input logic                       m_flit_valid,
    input logic                       m_flit_ready,
    input logic [`OLV_RPL_FLIT_W-1:0] m_flit_data,
    input logic                       s_flit_valid,
    input logic                       s_flit_ready,
    input logic [`OLV_RPL_FLIT_W-1:0] s_flit_data,
    input logic                       ll_quiesce_req,
    input logic                       ll_quiesce_ack,
    input logic                       ll_retrain_req,

    // APB3
    input logic s_apb_pready,
    input logic irq
);

  // Cycles since reset ended, saturating. Nothing is judged before the first
  // clock edge that saw reset, so a random start state is never flagged.
  logic [1:0] cycles_up;
  logic       reset_seen;

  initial begin
    cycles_up  = 2'd0;
    reset_seen = 1'b0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cycles_up  <= 2'd0;
      reset_seen <= 1'b1;
    end else if (cycles_up != 2'd3) begin
      cycles_up <= cycles_up + 2'd1;
    end
  end

  // in reset, or in the first cycle after it
  wire reset_outputs_due = reset_seen && cycles_up == 2'd0;
  wire checked = reset_seen && rst_n;

  // per-VC vectors widened to every VC number, so a VC at or above NUM_VC
  // reads as not ready and without credit
  localparam MAX_VC = `OLV_RPL_MAX_VC;
  wire  [MAX_VC-1:0] ready_all = MAX_VC'(m_rx_ready);
  wire  [MAX_VC-1:0] credit_all = MAX_VC'(tx_credit);
  logic [MAX_VC-1:0] ready_before;

  always @(posedge clk) begin
    ready_before <= ready_all;
  end

  wire presented_ready = ready_all[m_rx_vc];
  wire [MAX_VC-1:0] transfer_vc = m_rx_valid && presented_ready ? MAX_VC'(1) << m_rx_vc : '0;

  // verilog_format: off

  default clocking @(posedge clk); endclocking
  default disable iff (!checked);

  // reset
  reset_outputs_low :
  assert property (disable iff (!reset_seen) reset_outputs_due |->
      !s_tx_ready && tx_credit == '0 && !m_rx_valid && !tl_up && !tl_flushed && !m_flit_valid
      && !s_flit_ready && !ll_quiesce_ack && !ll_retrain_req && !irq);

  reset_apb_not_ready :
  assert property (disable iff (!reset_seen) !rst_n |-> !s_apb_pready);

  flit_ready_after_reset :
  assert property (cycles_up != 2'd0 |-> s_flit_ready);

  // The disable reads reset_seen after the first edge in reset has set it,
  // while the outputs are sampled before that edge has reset the flops, so
  // the antecedent takes reset_seen as sampled.
  control_outputs_known :
  assert property (disable iff (!reset_seen) reset_seen |-> !$isunknown({s_tx_ready, tx_credit,
      m_rx_valid, tl_up, tl_flushed, m_flit_valid, s_flit_ready, ll_quiesce_ack, ll_retrain_req, irq}));

  // transmit from the transaction layer; the first two rules bind the testbench
  tx_valid_held :
  assert property (s_tx_valid && !s_tx_ready |=> s_tx_valid && $stable(s_tx_vc) && $stable(s_tx_data));

  tx_ready_needs_credit :
  assert property (s_tx_ready |-> credit_all[s_tx_vc]);

  tx_quiet_when_down :
  assert property (!tl_up |-> !s_tx_ready && tx_credit == '0);

  // flits to the LPM
  flit_valid_held :
  assert property (m_flit_valid && !m_flit_ready |=> m_flit_valid && $stable(m_flit_data));

  flit_data_known :
  assert property (m_flit_valid |-> !$isunknown(m_flit_data));

  // flits from the LPM, a testbench rule
  rx_flit_valid_held :
  assert property (s_flit_valid && !s_flit_ready |=> s_flit_valid && $stable(s_flit_data));

  // payloads to the transaction layer: a payload that does not transfer stays,
  // or gives way to a VC whose consumer was ready, or goes with a flush
  rx_vc_legal :
  assert property (m_rx_valid |-> 32'(m_rx_vc) < NUM_VC && !$isunknown(m_rx_data));

  rx_only_when_up :
  assert property (m_rx_valid |-> tl_up);

  rx_held_or_switched :
  assert property (m_rx_valid && !presented_ready |=> tl_flushed
      || m_rx_valid && ($stable(m_rx_vc) && $stable(m_rx_data)
                        || m_rx_vc != $past(m_rx_vc) && ready_before[m_rx_vc]));

  // The consumer rule binds the testbench: a ready that is high stays high
  // until its VC transfers. It may fall in the cycle of tl_flushed or later,
  // and anything goes in reset.
  rx_ready_kept :
  assert property (!tl_flushed |=> tl_flushed || ($past(ready_all & ~transfer_vc) & ~ready_all) == '0);

  // pulses
  flushed_pulse :
  assert property (tl_flushed |=> !tl_flushed);

  flushed_takes_down :
  assert property (tl_flushed |-> !tl_up);

  retrain_pulse :
  assert property (ll_retrain_req |=> !ll_retrain_req);

  // quiesce: the acknowledgement needs the request in this cycle and the one
  // before, no payload presented now and an idle cycle before
  quiesce_ack_after_request :
  assert property (ll_quiesce_ack |-> ll_quiesce_req && $past(ll_quiesce_req));

  quiesce_ack_no_payload :
  assert property (ll_quiesce_ack |-> !s_tx_valid);

  quiesce_ack_when_idle :
  assert property (ll_quiesce_ack |->
      $past(!(s_tx_valid && s_tx_ready) && !m_flit_valid && !m_rx_valid));

  // covers
  rx_switch :
  cover property (m_rx_valid && !presented_ready ##1 m_rx_valid && m_rx_vc != $past(m_rx_vc));

  flush :
  cover property (tl_flushed);

  retrain_request :
  cover property (ll_retrain_req);

  quiesce_ack :
  cover property (ll_quiesce_ack && ll_quiesce_req);

  // verilog_format: on

endmodule

bind olv_rpl olv_rpl_checker #(
    .NUM_VC(NUM_VC)
) u_olv_rpl_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_tx_valid    (s_tx_valid),
    .s_tx_ready    (s_tx_ready),
    .s_tx_vc       (s_tx_vc),
    .s_tx_data     (s_tx_data),
    .tx_credit     (tx_credit),
    .m_rx_valid    (m_rx_valid),
    .m_rx_ready    (m_rx_ready),
    .m_rx_vc       (m_rx_vc),
    .m_rx_data     (m_rx_data),
    .tl_up         (tl_up),
    .tl_flushed    (tl_flushed),
    .m_flit_valid  (m_flit_valid),
    .m_flit_ready  (m_flit_ready),
    .m_flit_data   (m_flit_data),
    .s_flit_valid  (s_flit_valid),
    .s_flit_ready  (s_flit_ready),
    .s_flit_data   (s_flit_data),
    .ll_quiesce_req(ll_quiesce_req),
    .ll_quiesce_ack(ll_quiesce_ack),
    .ll_retrain_req(ll_retrain_req),
    .s_apb_pready  (s_apb_pready),
    .irq           (irq)
);
