// One complete port for synthesis: Olivares-MTL over Olivares-RPL over Olivares-LPM

`include "olv_lpm_defs.vh"
`include "olv_rpl_defs.vh"
`include "olv_mtl_defs.vh"

module olv_port #(
    parameter LANE_W = 320,
    parameter NUM_TAGS = 256,
    parameter ID_W = 10,
    parameter CPL_DEPTH = 64
) (
    input wire clk,
    input wire rst_n,

    // local requests and responses
    input wire s_req_valid,
    output wire s_req_ready,
    input wire [`OLV_MTL_OP_W-1:0] s_req_op,
    input wire [ID_W-1:0] s_req_id,
    input wire [`OLV_MTL_ADDR_W-1:0] s_req_addr,
    input wire [2:0] s_req_lines,
    input wire s_req_ordered,
    input wire [`OLV_MTL_MASK_W-1:0] s_req_mask,
    input wire [`OLV_MTL_DATA_W-1:0] s_req_data,
    input wire [`OLV_MTL_AMO_W-1:0] s_req_amo_op,
    input wire s_req_amo_size,
    output wire m_rsp_valid,
    input wire m_rsp_ready,
    output wire [ID_W-1:0] m_rsp_id,
    output wire [`OLV_MTL_STATUS_W-1:0] m_rsp_status,
    output wire [`OLV_MTL_DATA_W-1:0] m_rsp_data,

    // local memory
    output wire m_mem_req_valid,
    input wire m_mem_req_ready,
    output wire [`OLV_MTL_OP_W-1:0] m_mem_req_op,
    output wire [`OLV_MTL_BLOCK_ADDR_W-1:0] m_mem_req_addr,
    output wire [`OLV_MTL_NUM_LANES-1:0] m_mem_req_lines,
    output wire [`OLV_MTL_MASK_W-1:0] m_mem_req_mask,
    output wire [`OLV_MTL_DATA_W-1:0] m_mem_req_data,
    output wire [`OLV_MTL_AMO_W-1:0] m_mem_req_amo_op,
    output wire m_mem_req_amo_size,
    output wire [$clog2(CPL_DEPTH)-1:0] m_mem_req_tag,
    input wire s_mem_rsp_valid,
    output wire s_mem_rsp_ready,
    input wire [$clog2(CPL_DEPTH)-1:0] s_mem_rsp_tag,
    input wire s_mem_rsp_error,
    input wire [`OLV_MTL_DATA_W-1:0] s_mem_rsp_data,
    input wire mem_idle,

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

    // Olivares-MTL registers
    input wire mtl_s_apb_psel,
    input wire mtl_s_apb_penable,
    input wire mtl_s_apb_pwrite,
    input wire [11:0] mtl_s_apb_paddr,
    input wire [31:0] mtl_s_apb_pwdata,
    output wire [31:0] mtl_s_apb_prdata,
    output wire mtl_s_apb_pready,
    output wire mtl_s_apb_pslverr,
    output wire mtl_irq,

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
    output wire lpm_irq
);

  localparam NUM_VC = `OLV_MTL_NUM_VC;

  // transaction layer to replay layer
  wire s_tx_valid;
  wire s_tx_ready;
  wire [`OLV_RPL_VC_W-1:0] s_tx_vc;
  wire [`OLV_RPL_PAYLOAD_W-1:0] s_tx_data;
  wire [NUM_VC-1:0] tx_credit;
  wire [NUM_VC-1:0] tx_credit_two;
  wire m_rx_valid;
  wire [NUM_VC-1:0] m_rx_ready;
  wire [`OLV_RPL_VC_W-1:0] m_rx_vc;
  wire [`OLV_RPL_PAYLOAD_W-1:0] m_rx_data;
  wire tl_up;
  wire tl_flushed;

  // replay layer to link layer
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

  olv_mtl #(
      .NUM_TAGS(NUM_TAGS),
      .ID_W(ID_W),
      .CPL_DEPTH(CPL_DEPTH)
  ) u_mtl (
      .clk(clk),
      .rst_n(rst_n),
      .s_req_valid(s_req_valid),
      .s_req_ready(s_req_ready),
      .s_req_op(s_req_op),
      .s_req_id(s_req_id),
      .s_req_addr(s_req_addr),
      .s_req_lines(s_req_lines),
      .s_req_ordered(s_req_ordered),
      .s_req_mask(s_req_mask),
      .s_req_data(s_req_data),
      .s_req_amo_op(s_req_amo_op),
      .s_req_amo_size(s_req_amo_size),
      .m_rsp_valid(m_rsp_valid),
      .m_rsp_ready(m_rsp_ready),
      .m_rsp_id(m_rsp_id),
      .m_rsp_status(m_rsp_status),
      .m_rsp_data(m_rsp_data),
      .m_mem_req_valid(m_mem_req_valid),
      .m_mem_req_ready(m_mem_req_ready),
      .m_mem_req_op(m_mem_req_op),
      .m_mem_req_addr(m_mem_req_addr),
      .m_mem_req_lines(m_mem_req_lines),
      .m_mem_req_mask(m_mem_req_mask),
      .m_mem_req_data(m_mem_req_data),
      .m_mem_req_amo_op(m_mem_req_amo_op),
      .m_mem_req_amo_size(m_mem_req_amo_size),
      .m_mem_req_tag(m_mem_req_tag),
      .s_mem_rsp_valid(s_mem_rsp_valid),
      .s_mem_rsp_ready(s_mem_rsp_ready),
      .s_mem_rsp_tag(s_mem_rsp_tag),
      .s_mem_rsp_error(s_mem_rsp_error),
      .s_mem_rsp_data(s_mem_rsp_data),
      .mem_idle(mem_idle),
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
      .s_apb_psel(mtl_s_apb_psel),
      .s_apb_penable(mtl_s_apb_penable),
      .s_apb_pwrite(mtl_s_apb_pwrite),
      .s_apb_paddr(mtl_s_apb_paddr),
      .s_apb_pwdata(mtl_s_apb_pwdata),
      .s_apb_prdata(mtl_s_apb_prdata),
      .s_apb_pready(mtl_s_apb_pready),
      .s_apb_pslverr(mtl_s_apb_pslverr),
      .irq(mtl_irq)
  );

  olv_rpl #(
      .NUM_VC(NUM_VC)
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
      .LANE_W(LANE_W)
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
