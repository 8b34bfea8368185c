// Reset from an unknown start: every control output of Olivares-RPL known once reset ends

`include "olv_rpl_defs.vh"

module olv_rpl_xstart_tb;

  localparam NUM_VC = 2;
  localparam VC_W = `OLV_RPL_VC_W;
  localparam PAYLOAD_W = `OLV_RPL_PAYLOAD_W;
  localparam FLIT_W = `OLV_RPL_FLIT_W;
  localparam RESET_CYCLES = 16;
  localparam WATCH_CYCLES = 64;

  reg clk = 1'b0;
  reg rst_n = 1'b0;

  // inputs held at rest: transaction layer idle and ready, link down
  wire s_tx_ready;
  wire [NUM_VC-1:0] tx_credit;
  wire [NUM_VC-1:0] tx_credit_two;
  wire m_rx_valid;
  wire [VC_W-1:0] m_rx_vc;
  wire [PAYLOAD_W-1:0] m_rx_data;
  wire tl_up;
  wire tl_flushed;
  wire m_flit_valid;
  wire [FLIT_W-1:0] m_flit_data;
  wire s_flit_ready;
  wire ll_quiesce_ack;
  wire ll_retrain_req;
  wire [31:0] s_apb_prdata;
  wire s_apb_pready;
  wire s_apb_pslverr;
  wire irq;

  olv_rpl u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_tx_valid(1'b0),
      .s_tx_ready(s_tx_ready),
      .s_tx_vc({VC_W{1'b0}}),
      .s_tx_data({PAYLOAD_W{1'b0}}),
      .tx_credit(tx_credit),
      .tx_credit_two(tx_credit_two),
      .m_rx_valid(m_rx_valid),
      .m_rx_ready({NUM_VC{1'b1}}),
      .m_rx_vc(m_rx_vc),
      .m_rx_data(m_rx_data),
      .tl_up(tl_up),
      .tl_flushed(tl_flushed),
      .m_flit_valid(m_flit_valid),
      .m_flit_ready(1'b1),
      .m_flit_data(m_flit_data),
      .s_flit_valid(1'b0),
      .s_flit_ready(s_flit_ready),
      .s_flit_data({FLIT_W{1'b0}}),
      .ll_quiesce_req(1'b0),
      .ll_quiesce_ack(ll_quiesce_ack),
      .ll_retrain_req(ll_retrain_req),
      .ll_link_up(1'b0),
      .ll_rx_drop(1'b0),
      .s_apb_psel(1'b0),
      .s_apb_penable(1'b0),
      .s_apb_pwrite(1'b0),
      .s_apb_paddr(12'h000),
      .s_apb_pwdata(32'h0000_0000),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .irq(irq)
  );

  always #1.5625 clk = ~clk;

  integer unknown_bits = 0;

  task automatic check_bits(input string name, input logic [63:0] value, input integer width);
    for (int bit_index = 0; bit_index < width; bit_index++) begin
      if ($isunknown(value[bit_index])) begin
        unknown_bits++;
        if (width == 1) begin
          $display("unknown after reset: %s", name);
        end else begin
          $display("unknown after reset: %s[%0d]", name, bit_index);
        end
      end
    end
  endtask

  task automatic check_controls;
    check_bits("s_tx_ready", s_tx_ready, 1);
    check_bits("tx_credit", tx_credit, NUM_VC);
    check_bits("tx_credit_two", tx_credit_two, NUM_VC);
    check_bits("m_rx_valid", m_rx_valid, 1);
    check_bits("m_rx_vc", m_rx_vc, VC_W);
    check_bits("tl_up", tl_up, 1);
    check_bits("tl_flushed", tl_flushed, 1);
    check_bits("m_flit_valid", m_flit_valid, 1);
    check_bits("s_flit_ready", s_flit_ready, 1);
    check_bits("ll_quiesce_ack", ll_quiesce_ack, 1);
    check_bits("ll_retrain_req", ll_retrain_req, 1);
    check_bits("s_apb_pready", s_apb_pready, 1);
    check_bits("s_apb_pslverr", s_apb_pslverr, 1);
    check_bits("irq", irq, 1);
  endtask

  // The outputs are checked on the last edge in reset and on every edge of
  // the watch window after it, each time just before the edge.
  initial begin
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    check_controls();
    rst_n = 1'b1;
    for (int cycle = 0; cycle < WATCH_CYCLES; cycle++) begin
      @(negedge clk);
      if (unknown_bits == 0) begin
        check_controls();
        if (unknown_bits != 0) begin
          $display("first unknown %0d cycles after reset", cycle + 1);
        end
      end
    end
    if (unknown_bits != 0) begin
      $error("%0d control output bits unknown after reset", unknown_bits);
    end else begin
      $display("every control output known through %0d cycles after reset", WATCH_CYCLES);
    end
    $finish;
  end

endmodule
