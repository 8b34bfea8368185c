// APB and interrupt rules of the Olivares-RPL register file

`include "olv_rpl_defs.vh"

module olv_rpl_regs_checker (
    input logic clk,
    input logic rst_n,

    // APB3
    input logic        s_apb_psel,
    input logic        s_apb_penable,
    input logic        s_apb_pwrite,
    input logic [11:0] s_apb_paddr,
    input logic [31:0] s_apb_pwdata,
    input logic [31:0] s_apb_prdata,
    input logic        s_apb_pready,
    input logic        s_apb_pslverr,

    // interrupt
    input logic                      irq,
    input logic [`OLV_RPL_IRQ_W-1:0] irq_status,
    input logic [`OLV_RPL_IRQ_W-1:0] irq_enable
);

  // register map, byte offsets with bits 1:0 cleared
  logic [11:0] word;
  logic        mapped;
  wire         access = s_apb_psel && s_apb_penable;

  assign word = {s_apb_paddr[11:2], 2'b00};

  always_comb begin
    case (word)
      `OLV_RPL_A_ID, `OLV_RPL_A_CAP, `OLV_RPL_A_CTRL, `OLV_RPL_A_STATUS, `OLV_RPL_A_IRQ_STATUS,
      `OLV_RPL_A_IRQ_ENABLE, `OLV_RPL_A_CREDIT0, `OLV_RPL_A_CREDIT1, `OLV_RPL_A_CREDIT2,
      `OLV_RPL_A_CREDIT3, `OLV_RPL_A_ACK_DELAY, `OLV_RPL_A_REPLAY_TIMEOUT,
      `OLV_RPL_A_NAK_TIMEOUT, `OLV_RPL_A_REFRESH_TIMEOUT, `OLV_RPL_A_INIT_INTERVAL,
      `OLV_RPL_A_RETRY_LIMIT:
      mapped = 1'b1;
      default: mapped = word >= `OLV_RPL_A_CNT_CRC && word <= `OLV_RPL_A_CNT_REFRESH;
    endcase
  end

  // Set after an edge that saw reset, when every register has its reset
  // value. The edge at time zero from a random clock start is ignored.
  logic after_reset_edge;

  initial begin
    after_reset_edge = 1'b0;
  end

  always @(posedge clk) begin
    if ($time > 0) begin
      after_reset_edge <= !rst_n;
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // verilog_format: off

  // reset
  reset_not_ready :
  assert property (disable iff (1'b0) !rst_n |-> !s_apb_pready && !s_apb_pslverr);

  reset_no_irq :
  assert property (disable iff (1'b0) after_reset_edge |-> !irq);

  // Slave side. Reset is also in each antecedent, because disable iff sees
  // its current value and a reset released at an edge would otherwise be
  // judged against outputs sampled while it was still low.
  ready_in_access :
  assert property (rst_n && access |-> s_apb_pready);

  ready_only_in_access :
  assert property (rst_n && s_apb_pready |-> access);

  error_only_with_ready :
  assert property (rst_n && s_apb_pslverr |-> s_apb_pready);

  error_for_unmapped :
  assert property (rst_n && access |-> s_apb_pslverr == !mapped);

  unmapped_reads_zero :
  assert property (rst_n && access && !s_apb_pwrite && !mapped |-> s_apb_prdata == 32'd0);

  read_data_known :
  assert property (rst_n && access && !s_apb_pwrite |-> !$isunknown(s_apb_prdata));

  // interrupt
  irq_is_enabled_status :
  assert property (rst_n |-> irq == |(irq_status & irq_enable));

  irq_known :
  assert property (!$isunknown(irq));

  // master side, to catch a broken testbench driver
  setup_then_access :
  assert property (s_apb_psel && !s_apb_penable |=> s_apb_psel && s_apb_penable);

  access_stable :
  assert property (s_apb_psel && !s_apb_penable |=>
      $stable(s_apb_paddr) && $stable(s_apb_pwrite) && (!s_apb_pwrite || $stable(s_apb_pwdata)));

  // covers
  read_access :
  cover property (access && !s_apb_pwrite && mapped);

  write_access :
  cover property (access && s_apb_pwrite && mapped);

  error_access :
  cover property (access && s_apb_pslverr);

  irq_raised :
  cover property (!irq ##1 irq);

  irq_cleared :
  cover property (irq ##1 !irq);

  // verilog_format: on

endmodule

bind olv_rpl_regs olv_rpl_regs_checker u_olv_rpl_regs_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_apb_psel   (s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite (s_apb_pwrite),
    .s_apb_paddr  (s_apb_paddr),
    .s_apb_pwdata (s_apb_pwdata),
    .s_apb_prdata (s_apb_prdata),
    .s_apb_pready (s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .irq          (irq),
    .irq_status   (irq_status_reg),
    .irq_enable   (irq_enable_reg)
);
