// Port rules of one Olivares-LPM instance

`include "olv_lpm_defs.vh"

module olv_lpm_checker #(
    parameter LANE_W = 320
) (
    input logic clk,
    input logic rst_n,

    // link layer
    input logic                             s_tx_valid,
    input logic                             s_tx_ready,
    input logic [`OLV_NUM_LANES*LANE_W-1:0] s_tx_data,
    input logic                             m_rx_valid,
    input logic                             m_rx_ready,
    input logic [`OLV_NUM_LANES*LANE_W-1:0] m_rx_data,
    input logic                             ll_quiesce_req,
    input logic                             ll_link_up,
    input logic                             ll_rx_drop,
    input logic                             irq,

    // PHY
    input logic [  `OLV_NUM_LANES-1:0] phy_tx_eidle,
    input logic [2*`OLV_NUM_LANES-1:0] phy_tx_pstate_req,
    input logic [2*`OLV_NUM_LANES-1:0] phy_tx_pstate,
    input logic [2*`OLV_NUM_LANES-1:0] phy_rx_pstate_req,

    // APB3
    input logic        s_apb_psel,
    input logic        s_apb_penable,
    input logic        s_apb_pwrite,
    input logic [11:0] s_apb_paddr,
    input logic [31:0] s_apb_pwdata,
    input logic [31:0] s_apb_prdata,
    input logic        s_apb_pready,
    input logic        s_apb_pslverr,

    // link state register
    input logic [2:0] link_state
);

  localparam NUM_LANES = `OLV_NUM_LANES;

  // Reset history starts cleared, so that the cycles before the first reset
  // are not judged, also in a run that starts every flop from a random
  // value. Verilator can see a rising clock edge at time zero, from the
  // random start value of the clock, that the design does not see, so that
  // edge is ignored here.
  logic after_reset_edge;
  logic reset_seen;

  initial begin
    after_reset_edge = 1'b0;
    reset_seen = 1'b0;
  end

  always @(posedge clk) begin
    if ($time > 0) begin
      after_reset_edge <= !rst_n;
      if (!rst_n) begin
        reset_seen <= 1'b1;
      end
    end
  end

  wire  in_reset = after_reset_edge;
  wire  running = reset_seen;

  // APB decode of the register map
  logic apb_mapped;
  wire  apb_access = s_apb_psel && s_apb_penable;

  always_comb begin
    case (s_apb_paddr[11:2])
      10'h000, 10'h001, 10'h002, 10'h003, 10'h004, 10'h005, 10'h006, 10'h007, 10'h008, 10'h009,
      10'h00A, 10'h00B, 10'h00C, 10'h00D, 10'h00E, 10'h00F, 10'h010, 10'h020, 10'h021, 10'h022,
      10'h023, 10'h028, 10'h029, 10'h02A, 10'h02B, 10'h02C, 10'h02D:
      apb_mapped = 1'b1;
      default: apb_mapped = 1'b0;
    endcase
  end

  // verilog_format: off

  // outputs during and right after reset
  reset_outputs :
  assert property (@(posedge clk) in_reset |->
      !s_tx_ready && !m_rx_valid && !ll_quiesce_req && !ll_link_up && !ll_rx_drop && !irq
      && (&phy_tx_eidle)
      && (phy_tx_pstate_req == {NUM_LANES{`OLV_PS_OFF}})
      && (phy_rx_pstate_req == {NUM_LANES{`OLV_PS_OFF}}));

  reset_apb_not_ready :
  assert property (@(posedge clk) running && !rst_n |-> !s_apb_pready);

  reset_link_disabled :
  assert property (@(posedge clk) in_reset |-> link_state == `OLV_LINK_DISABLED);

  control_outputs_known :
  assert property (@(posedge clk) running |->
      !$isunknown({s_tx_ready, m_rx_valid, ll_quiesce_req, ll_link_up, ll_rx_drop, irq,
                   phy_tx_eidle, phy_tx_pstate_req, phy_rx_pstate_req, s_apb_pready,
                   link_state}));

  // transmit stream, the link layer's side
  tx_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_tx_valid && !s_tx_ready |=> s_tx_valid && $stable(s_tx_data));

  // receive stream, the block's side
  rx_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rx_valid && !m_rx_ready |=> m_rx_valid && $stable(m_rx_data));

  rx_data_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rx_valid |-> !$isunknown(m_rx_data));

  // APB3 slave
  apb_ready :
  assert property (@(posedge clk) running && rst_n && apb_access |-> s_apb_pready);

  apb_mapped_no_error :
  assert property (@(posedge clk) running && rst_n && apb_access && apb_mapped |->
      !s_apb_pslverr);

  apb_unmapped_error :
  assert property (@(posedge clk) running && rst_n && apb_access && !apb_mapped |->
      s_apb_pslverr && (s_apb_pwrite || s_apb_prdata == 32'd0));

  apb_read_known :
  assert property (@(posedge clk) running && rst_n && apb_access && !s_apb_pwrite |->
      !$isunknown(s_apb_prdata));

  // APB3 master rules, to catch a broken testbench driver
  apb_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_psel && !s_apb_penable |=> s_apb_psel && s_apb_penable);

  apb_access_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_psel && !s_apb_penable |=>
      $stable(s_apb_paddr) && $stable(s_apb_pwrite) && (!s_apb_pwrite || $stable(s_apb_pwdata)));

  // PHY lanes
  genvar lane;
  generate
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_lane
      tx_eidle_unless_p0 :
      assert property (@(posedge clk) running && rst_n
          && phy_tx_pstate[2*lane+:2] != `OLV_PS_P0 |-> phy_tx_eidle[lane]);

      rx_never_p0s :
      assert property (@(posedge clk) running |->
          phy_rx_pstate_req[2*lane+:2] != `OLV_PS_P0S);
    end
  endgenerate

  // link state
  link_state_legal :
  assert property (@(posedge clk) running |->
      link_state inside {`OLV_LINK_DISABLED, `OLV_LINK_TRAINING, `OLV_LINK_L0,
                         `OLV_LINK_L1_ENTRY, `OLV_LINK_L1, `OLV_LINK_DOWN});

  // verilog_format: on

endmodule

bind olv_lpm olv_lpm_checker #(
    .LANE_W(LANE_W)
) u_olv_lpm_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_tx_valid       (s_tx_valid),
    .s_tx_ready       (s_tx_ready),
    .s_tx_data        (s_tx_data),
    .m_rx_valid       (m_rx_valid),
    .m_rx_ready       (m_rx_ready),
    .m_rx_data        (m_rx_data),
    .ll_quiesce_req   (ll_quiesce_req),
    .ll_link_up       (ll_link_up),
    .ll_rx_drop       (ll_rx_drop),
    .irq              (irq),
    .phy_tx_eidle     (phy_tx_eidle),
    .phy_tx_pstate_req(phy_tx_pstate_req),
    .phy_tx_pstate    (phy_tx_pstate),
    .phy_rx_pstate_req(phy_rx_pstate_req),
    .s_apb_psel       (s_apb_psel),
    .s_apb_penable    (s_apb_penable),
    .s_apb_pwrite     (s_apb_pwrite),
    .s_apb_paddr      (s_apb_paddr),
    .s_apb_pwdata     (s_apb_pwdata),
    .s_apb_prdata     (s_apb_prdata),
    .s_apb_pready     (s_apb_pready),
    .s_apb_pslverr    (s_apb_pslverr),
    .link_state       (link_state)
);
