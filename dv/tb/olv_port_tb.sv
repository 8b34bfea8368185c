// One complete port: an Olivares-RPL over an Olivares-LPM, joined by name

`include "olv_lpm_defs.vh"
`include "olv_rpl_defs.vh"

module olv_port_tb #(
    parameter LANE_W = 320,
    parameter HAS_L0S = 1,
    parameter HAS_X2 = 1,
    parameter HAS_RESIDENCY = 1,
    parameter NUM_VC = 2,
    parameter REPLAY_DEPTH = 128,
    parameter RX_DEPTH = 128
) (
    input wire clk,
    input wire rst_n,

    // transaction layer
    input wire s_tx_valid,
    output wire s_tx_ready,
    input wire [`OLV_RPL_VC_W-1:0] s_tx_vc,
    input wire [`OLV_RPL_PAYLOAD_W-1:0] s_tx_data,
    output wire [NUM_VC-1:0] tx_credit,
    output wire [NUM_VC-1:0] tx_credit_two,
    output wire m_rx_valid,
    input wire [NUM_VC-1:0] m_rx_ready,
    output wire [`OLV_RPL_VC_W-1:0] m_rx_vc,
    output wire [`OLV_RPL_PAYLOAD_W-1:0] m_rx_data,
    output wire tl_up,
    output wire tl_flushed,

    // PHY
    output wire [`OLV_NUM_LANES*LANE_W-1:0] phy_tx_data,
    output wire [`OLV_NUM_LANES-1:0] phy_tx_ctrl,
    output wire [`OLV_NUM_LANES-1:0] phy_tx_eidle,
    output wire [2*`OLV_NUM_LANES-1:0] phy_tx_pstate_req,
    input wire [2*`OLV_NUM_LANES-1:0] phy_tx_pstate,
    input wire [`OLV_NUM_LANES*LANE_W-1:0] phy_rx_data,
    input wire [`OLV_NUM_LANES-1:0] phy_rx_ctrl,
    input wire [`OLV_NUM_LANES-1:0] phy_rx_lock,
    input wire [`OLV_NUM_LANES-1:0] phy_rx_eidle,
    output wire [2*`OLV_NUM_LANES-1:0] phy_rx_pstate_req,
    input wire [2*`OLV_NUM_LANES-1:0] phy_rx_pstate,

    // Olivares-RPL registers
    input wire rpl_s_apb_psel,
    input wire rpl_s_apb_penable,
    input wire rpl_s_apb_pwrite,
    input wire [11:0] rpl_s_apb_paddr,
    input wire [31:0] rpl_s_apb_pwdata,
    output wire [31:0] rpl_s_apb_prdata,
    output wire rpl_s_apb_pready,
    output wire rpl_s_apb_pslverr,
    output wire rpl_irq,

    // Olivares-LPM registers
    input wire lpm_s_apb_psel,
    input wire lpm_s_apb_penable,
    input wire lpm_s_apb_pwrite,
    input wire [11:0] lpm_s_apb_paddr,
    input wire [31:0] lpm_s_apb_pwdata,
    output wire [31:0] lpm_s_apb_prdata,
    output wire lpm_s_apb_pready,
    output wire lpm_s_apb_pslverr,
    output wire lpm_irq,

    // taps of the nets between the two blocks, for the bench's monitors
    output wire mon_tx_flit_valid,
    output wire mon_tx_flit_ready,
    output wire [1:0] mon_tx_flit_type,
    output wire mon_rx_flit_valid,
    output wire mon_rx_flit_ready,
    output wire [`OLV_RPL_FLIT_W-1:0] mon_rx_flit_data,
    output wire mon_ll_quiesce_req,
    output wire mon_ll_quiesce_ack,
    output wire mon_ll_retrain_req,
    output wire mon_ll_link_up,
    output wire mon_ll_rx_drop
);

  wire m_flit_valid;
  wire m_flit_ready;
  wire [`OLV_RPL_FLIT_W-1:0] m_flit_data;
  wire s_flit_valid;
  wire s_flit_ready;
  wire [`OLV_RPL_FLIT_W-1:0] s_flit_data;
  wire ll_quiesce_req;
  wire ll_quiesce_ack;
  wire ll_retrain_req;
  wire ll_link_up;
  wire ll_rx_drop;

  assign mon_tx_flit_valid = m_flit_valid;
  assign mon_tx_flit_ready = m_flit_ready;
  assign mon_tx_flit_type = m_flit_data[1:0];
  assign mon_rx_flit_valid = s_flit_valid;
  assign mon_rx_flit_ready = s_flit_ready;
  assign mon_rx_flit_data = s_flit_data;
  assign mon_ll_quiesce_req = ll_quiesce_req;
  assign mon_ll_quiesce_ack = ll_quiesce_ack;
  assign mon_ll_retrain_req = ll_retrain_req;
  assign mon_ll_link_up = ll_link_up;
  assign mon_ll_rx_drop = ll_rx_drop;

  olv_rpl #(
      .NUM_VC(NUM_VC),
      .REPLAY_DEPTH(REPLAY_DEPTH),
      .RX_DEPTH(RX_DEPTH)
  ) u_rpl (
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
      .s_apb_psel(rpl_s_apb_psel),
      .s_apb_penable(rpl_s_apb_penable),
      .s_apb_pwrite(rpl_s_apb_pwrite),
      .s_apb_paddr(rpl_s_apb_paddr),
      .s_apb_pwdata(rpl_s_apb_pwdata),
      .s_apb_prdata(rpl_s_apb_prdata),
      .s_apb_pready(rpl_s_apb_pready),
      .s_apb_pslverr(rpl_s_apb_pslverr),
      .irq(rpl_irq)
  );

  olv_lpm #(
      .LANE_W(LANE_W),
      .HAS_L0S(HAS_L0S),
      .HAS_X2(HAS_X2),
      .HAS_RESIDENCY(HAS_RESIDENCY)
  ) u_lpm (
      .clk(clk),
      .rst_n(rst_n),
      .s_tx_valid(m_flit_valid),
      .s_tx_ready(m_flit_ready),
      .s_tx_data(m_flit_data),
      .m_rx_valid(s_flit_valid),
      .m_rx_ready(s_flit_ready),
      .m_rx_data(s_flit_data),
      .ll_quiesce_req(ll_quiesce_req),
      .ll_quiesce_ack(ll_quiesce_ack),
      .ll_retrain_req(ll_retrain_req),
      .ll_link_up(ll_link_up),
      .ll_rx_drop(ll_rx_drop),
      .irq(lpm_irq),
      .phy_tx_data(phy_tx_data),
      .phy_tx_ctrl(phy_tx_ctrl),
      .phy_tx_eidle(phy_tx_eidle),
      .phy_tx_pstate_req(phy_tx_pstate_req),
      .phy_tx_pstate(phy_tx_pstate),
      .phy_rx_data(phy_rx_data),
      .phy_rx_ctrl(phy_rx_ctrl),
      .phy_rx_lock(phy_rx_lock),
      .phy_rx_eidle(phy_rx_eidle),
      .phy_rx_pstate_req(phy_rx_pstate_req),
      .phy_rx_pstate(phy_rx_pstate),
      .s_apb_psel(lpm_s_apb_psel),
      .s_apb_penable(lpm_s_apb_penable),
      .s_apb_pwrite(lpm_s_apb_pwrite),
      .s_apb_paddr(lpm_s_apb_paddr),
      .s_apb_pwdata(lpm_s_apb_pwdata),
      .s_apb_prdata(lpm_s_apb_prdata),
      .s_apb_pready(lpm_s_apb_pready),
      .s_apb_pslverr(lpm_s_apb_pslverr)
  );

endmodule
