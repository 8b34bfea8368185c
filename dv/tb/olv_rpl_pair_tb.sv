// Two Olivares-RPL ports, A and B, for the cocotb pair testbench

`include "olv_rpl_defs.vh"

module olv_rpl_pair_tb #(
    parameter NUM_VC = 2,
    parameter REPLAY_DEPTH = 128,
    parameter RX_DEPTH = 128
) (
    input wire clk,
    input wire a_rst_n,
    input wire a_s_tx_valid,
    output wire a_s_tx_ready,
    input wire [`OLV_RPL_VC_W-1:0] a_s_tx_vc,
    input wire [`OLV_RPL_PAYLOAD_W-1:0] a_s_tx_data,
    output wire [NUM_VC-1:0] a_tx_credit,
    output wire a_m_rx_valid,
    input wire [NUM_VC-1:0] a_m_rx_ready,
    output wire [`OLV_RPL_VC_W-1:0] a_m_rx_vc,
    output wire [`OLV_RPL_PAYLOAD_W-1:0] a_m_rx_data,
    output wire a_tl_up,
    output wire a_tl_flushed,
    output wire a_m_flit_valid,
    input wire a_m_flit_ready,
    output wire [`OLV_RPL_FLIT_W-1:0] a_m_flit_data,
    input wire a_s_flit_valid,
    output wire a_s_flit_ready,
    input wire [`OLV_RPL_FLIT_W-1:0] a_s_flit_data,
    input wire a_ll_quiesce_req,
    output wire a_ll_quiesce_ack,
    output wire a_ll_retrain_req,
    input wire a_ll_link_up,
    input wire a_ll_rx_drop,
    input wire a_s_apb_psel,
    input wire a_s_apb_penable,
    input wire a_s_apb_pwrite,
    input wire [11:0] a_s_apb_paddr,
    input wire [31:0] a_s_apb_pwdata,
    output wire [31:0] a_s_apb_prdata,
    output wire a_s_apb_pready,
    output wire a_s_apb_pslverr,
    output wire a_irq,
    input wire b_rst_n,
    input wire b_s_tx_valid,
    output wire b_s_tx_ready,
    input wire [`OLV_RPL_VC_W-1:0] b_s_tx_vc,
    input wire [`OLV_RPL_PAYLOAD_W-1:0] b_s_tx_data,
    output wire [NUM_VC-1:0] b_tx_credit,
    output wire b_m_rx_valid,
    input wire [NUM_VC-1:0] b_m_rx_ready,
    output wire [`OLV_RPL_VC_W-1:0] b_m_rx_vc,
    output wire [`OLV_RPL_PAYLOAD_W-1:0] b_m_rx_data,
    output wire b_tl_up,
    output wire b_tl_flushed,
    output wire b_m_flit_valid,
    input wire b_m_flit_ready,
    output wire [`OLV_RPL_FLIT_W-1:0] b_m_flit_data,
    input wire b_s_flit_valid,
    output wire b_s_flit_ready,
    input wire [`OLV_RPL_FLIT_W-1:0] b_s_flit_data,
    input wire b_ll_quiesce_req,
    output wire b_ll_quiesce_ack,
    output wire b_ll_retrain_req,
    input wire b_ll_link_up,
    input wire b_ll_rx_drop,
    input wire b_s_apb_psel,
    input wire b_s_apb_penable,
    input wire b_s_apb_pwrite,
    input wire [11:0] b_s_apb_paddr,
    input wire [31:0] b_s_apb_pwdata,
    output wire [31:0] b_s_apb_prdata,
    output wire b_s_apb_pready,
    output wire b_s_apb_pslverr,
    output wire b_irq
);

  // Hold both ports in reset through the first clock edge, which the
  // simulator may see before the testbench has driven the resets.
  reg  power_on_done = 1'b0;
  wire a_port_rst_n = a_rst_n & power_on_done;
  wire b_port_rst_n = b_rst_n & power_on_done;

  always @(posedge clk) begin
    power_on_done <= 1'b1;
  end

  olv_rpl #(
      .NUM_VC(NUM_VC),
      .REPLAY_DEPTH(REPLAY_DEPTH),
      .RX_DEPTH(RX_DEPTH)
  ) u_port_a (
      .clk(clk),
      .rst_n(a_port_rst_n),
      .s_tx_valid(a_s_tx_valid),
      .s_tx_ready(a_s_tx_ready),
      .s_tx_vc(a_s_tx_vc),
      .s_tx_data(a_s_tx_data),
      .tx_credit(a_tx_credit),
      .m_rx_valid(a_m_rx_valid),
      .m_rx_ready(a_m_rx_ready),
      .m_rx_vc(a_m_rx_vc),
      .m_rx_data(a_m_rx_data),
      .tl_up(a_tl_up),
      .tl_flushed(a_tl_flushed),
      .m_flit_valid(a_m_flit_valid),
      .m_flit_ready(a_m_flit_ready),
      .m_flit_data(a_m_flit_data),
      .s_flit_valid(a_s_flit_valid),
      .s_flit_ready(a_s_flit_ready),
      .s_flit_data(a_s_flit_data),
      .ll_quiesce_req(a_ll_quiesce_req),
      .ll_quiesce_ack(a_ll_quiesce_ack),
      .ll_retrain_req(a_ll_retrain_req),
      .ll_link_up(a_ll_link_up),
      .ll_rx_drop(a_ll_rx_drop),
      .s_apb_psel(a_s_apb_psel),
      .s_apb_penable(a_s_apb_penable),
      .s_apb_pwrite(a_s_apb_pwrite),
      .s_apb_paddr(a_s_apb_paddr),
      .s_apb_pwdata(a_s_apb_pwdata),
      .s_apb_prdata(a_s_apb_prdata),
      .s_apb_pready(a_s_apb_pready),
      .s_apb_pslverr(a_s_apb_pslverr),
      .irq(a_irq)
  );

  olv_rpl #(
      .NUM_VC(NUM_VC),
      .REPLAY_DEPTH(REPLAY_DEPTH),
      .RX_DEPTH(RX_DEPTH)
  ) u_port_b (
      .clk(clk),
      .rst_n(b_port_rst_n),
      .s_tx_valid(b_s_tx_valid),
      .s_tx_ready(b_s_tx_ready),
      .s_tx_vc(b_s_tx_vc),
      .s_tx_data(b_s_tx_data),
      .tx_credit(b_tx_credit),
      .m_rx_valid(b_m_rx_valid),
      .m_rx_ready(b_m_rx_ready),
      .m_rx_vc(b_m_rx_vc),
      .m_rx_data(b_m_rx_data),
      .tl_up(b_tl_up),
      .tl_flushed(b_tl_flushed),
      .m_flit_valid(b_m_flit_valid),
      .m_flit_ready(b_m_flit_ready),
      .m_flit_data(b_m_flit_data),
      .s_flit_valid(b_s_flit_valid),
      .s_flit_ready(b_s_flit_ready),
      .s_flit_data(b_s_flit_data),
      .ll_quiesce_req(b_ll_quiesce_req),
      .ll_quiesce_ack(b_ll_quiesce_ack),
      .ll_retrain_req(b_ll_retrain_req),
      .ll_link_up(b_ll_link_up),
      .ll_rx_drop(b_ll_rx_drop),
      .s_apb_psel(b_s_apb_psel),
      .s_apb_penable(b_s_apb_penable),
      .s_apb_pwrite(b_s_apb_pwrite),
      .s_apb_paddr(b_s_apb_paddr),
      .s_apb_pwdata(b_s_apb_pwdata),
      .s_apb_prdata(b_s_apb_prdata),
      .s_apb_pready(b_s_apb_pready),
      .s_apb_pslverr(b_s_apb_pslverr),
      .irq(b_irq)
  );

endmodule
