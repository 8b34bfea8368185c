// Parameter shell around a netlist of the shipped Olivares-RPL build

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

  // The netlist is the shipped build, so any other is refused.
  initial begin
    if (NUM_VC != 2 || REPLAY_DEPTH != 128 || RX_DEPTH != 128) begin
      $fatal(
          1,
          "the netlist is the build NUM_VC 2, REPLAY_DEPTH 128, RX_DEPTH 128, asked for %0d, %0d, %0d",
          NUM_VC, REPLAY_DEPTH, RX_DEPTH);
    end
  end

  olv_rpl_netlist u_netlist (
      .clk(clk),
      .rst_n(rst_n),
      .s_tx_valid(s_tx_valid),
      .s_tx_ready(s_tx_ready),
      .s_tx_vc(s_tx_vc),
      .s_tx_data(s_tx_data),
      .tx_credit(tx_credit),
      .tx_credit_two(tx_credit_two),
      .m_rx_valid(m_rx_valid),
      .m_rx_ready(m_rx_ready),
      .m_rx_vc(m_rx_vc),
      .m_rx_data(m_rx_data),
      .tl_up(tl_up),
      .tl_flushed(tl_flushed),
      .m_flit_valid(m_flit_valid),
      .m_flit_ready(m_flit_ready),
      .m_flit_data(m_flit_data),
      .s_flit_valid(s_flit_valid),
      .s_flit_ready(s_flit_ready),
      .s_flit_data(s_flit_data),
      .ll_quiesce_req(ll_quiesce_req),
      .ll_quiesce_ack(ll_quiesce_ack),
      .ll_retrain_req(ll_retrain_req),
      .ll_link_up(ll_link_up),
      .ll_rx_drop(ll_rx_drop),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .irq(irq)
  );

endmodule
