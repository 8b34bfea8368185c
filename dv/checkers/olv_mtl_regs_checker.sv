// APB, interrupt and counter rules of the Olivares-MTL register file

`include "olv_mtl_defs.vh"

module olv_mtl_regs_checker (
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
    input logic [`OLV_MTL_IRQ_W-1:0] irq_status,
    input logic [`OLV_MTL_IRQ_W-1:0] irq_enable,

    // events and counters
    input logic [               `OLV_MTL_NUM_CNT-1:0] events,
    input logic [                `OLV_MTL_NUM_VC-1:0] malformed,
    input logic [`OLV_MTL_NUM_CNT*`OLV_MTL_CNT_W-1:0] counts
);

  localparam int NUM_CNT = `OLV_MTL_NUM_CNT;
  localparam int CNT_W = `OLV_MTL_CNT_W;
  localparam logic [CNT_W-1:0] FULL = '1;

  // register map, byte offsets with bits 1:0 cleared
  logic [11:0] word;
  logic        mapped;
  wire         access = s_apb_psel && s_apb_penable;
  wire         write = access && s_apb_pwrite;

  assign word = {s_apb_paddr[11:2], 2'b00};

  always_comb begin
    case (word)
      `OLV_MTL_A_ID, `OLV_MTL_A_CAP, `OLV_MTL_A_CTRL, `OLV_MTL_A_STATUS, `OLV_MTL_A_IRQ_STATUS,
      `OLV_MTL_A_IRQ_ENABLE, `OLV_MTL_A_APERTURE_BASE_LO, `OLV_MTL_A_APERTURE_BASE_HI,
      `OLV_MTL_A_APERTURE_LIMIT_LO, `OLV_MTL_A_APERTURE_LIMIT_HI, `OLV_MTL_A_TIMEOUT,
      `OLV_MTL_A_PACK_WAIT:
      mapped = 1'b1;
      default: mapped = word >= `OLV_MTL_A_CNT_BAD_REQUEST && word <= `OLV_MTL_A_CNT_COMPLETION;
    endcase
  end

  // events by IRQ_STATUS bit
  logic [`OLV_MTL_IRQ_W-1:0] irq_event;

  assign irq_event = {
    events[`OLV_MTL_E_FLUSH],
    events[`OLV_MTL_E_MALFORMED],
    events[`OLV_MTL_E_BAD_RESPONSE],
    events[`OLV_MTL_E_TIMEOUT]
  };

  // step of each counter in this cycle, and whether a write clears it
  logic [2*NUM_CNT-1:0] steps;
  logic [  NUM_CNT-1:0] clear;

  always_comb begin
    for (int c = 0; c < NUM_CNT; c++) begin
      steps[2*c+:2] = c == `OLV_MTL_E_MALFORMED ? 2'(malformed[0]) + 2'(malformed[1]) : 2'(events[c]);
      clear[c] = write && word == 12'(`OLV_MTL_A_CNT_BAD_REQUEST + 4 * c);
    end
  end

  // each counter's next value, from its step, saturation and clear
  logic [NUM_CNT*CNT_W-1:0] expected;
  logic [NUM_CNT*CNT_W-1:0] expected_q;
  logic                     expect_valid;

  always_comb begin
    for (int c = 0; c < NUM_CNT; c++) begin
      logic [CNT_W:0] sum;
      sum = {1'b0, counts[c*CNT_W+:CNT_W]} + (CNT_W + 1)'(steps[2*c+:2]);
      if (clear[c]) begin
        expected[c*CNT_W+:CNT_W] = CNT_W'(steps[2*c+:2]);
      end else if (sum[CNT_W]) begin
        expected[c*CNT_W+:CNT_W] = FULL;
      end else begin
        expected[c*CNT_W+:CNT_W] = sum[CNT_W-1:0];
      end
    end
  end

  always_ff @(posedge clk) begin
    expected_q   <= expected;
    expect_valid <= rst_n;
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

  // Flops start with random values in simulation, so the checks wait for the
  // first clock edge in reset. The flag has a declared initial value.
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  default disable iff (!rst_n || !reset_seen);

  // verilog_format: off

  // The top drives the MALFORMED event as the OR of the two VCs' pulses.
  malformed_event :
  assert property (events[`OLV_MTL_E_MALFORMED] == (malformed != '0));

  // reset
  reset_not_ready :
  assert property (disable iff (1'b0) !rst_n |-> !s_apb_pready && !s_apb_pslverr);

  reset_no_irq :
  assert property (disable iff (1'b0) after_reset_edge |-> !irq);

  // slave side
  ready_in_access :
  assert property (rst_n && access |-> s_apb_pready);

  ready_only_in_access :
  assert property (rst_n && s_apb_pready |-> access);

  error_for_unmapped :
  assert property (rst_n && access |-> s_apb_pslverr == !mapped);

  unmapped_reads_zero :
  assert property (rst_n && access && !s_apb_pwrite && !mapped |-> s_apb_prdata == 32'd0);

  read_data_known :
  assert property (rst_n && access && !s_apb_pwrite |-> !$isunknown(s_apb_prdata));

  id_value :
  assert property (rst_n && access && word == `OLV_MTL_A_ID |-> s_apb_prdata == `OLV_MTL_ID_VALUE);

  // interrupt
  irq_is_enabled_status :
  assert property (rst_n |-> irq == |(irq_status & irq_enable));

  irq_known :
  assert property (!$isunknown(irq));

  event_sets_status :
  assert property (rst_n && irq_event != '0 |=> (irq_status & $past(irq_event)) == $past(irq_event));

  clear_without_event :
  assert property (rst_n && write && word == `OLV_MTL_A_IRQ_STATUS |=>
      irq_status == (($past(irq_status) & ~$past(s_apb_pwdata[`OLV_MTL_IRQ_W-1:0])) | $past(irq_event)));

  // counters: step, saturate, clear to the step of the clearing cycle
  for (genvar c = 0; c < NUM_CNT; c++) begin : g_count
    wire [CNT_W-1:0] count = counts[c*CNT_W+:CNT_W];

    counter_steps :
    assert property (rst_n && expect_valid |-> count == expected_q[c*CNT_W+:CNT_W]);

    counter_saturates :
    assert property (rst_n && count == FULL && !clear[c] |=> count == FULL);

    counter_clears :
    assert property (rst_n && clear[c] |=> count == CNT_W'($past(steps[2*c+:2])));

    counter_reads :
    assert property (rst_n && access && !s_apb_pwrite &&
        word == 12'(`OLV_MTL_A_CNT_BAD_REQUEST + 4 * c) |-> s_apb_prdata == 32'(count));

    counter_full :
    cover property (count == FULL);
  end

  // covers
  read_access :
  cover property (access && !s_apb_pwrite && mapped);

  write_access :
  cover property (access && s_apb_pwrite && mapped);

  error_access :
  cover property (access && s_apb_pslverr);

  clear_meets_event :
  cover property (write && word == `OLV_MTL_A_IRQ_STATUS && (s_apb_pwdata[3:0] & irq_event) != '0);

  two_malformed :
  cover property (malformed == 2'b11);

  irq_raised :
  cover property (!irq ##1 irq);

  // verilog_format: on

endmodule

bind olv_mtl_regs olv_mtl_regs_checker u_olv_mtl_regs_checker (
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
    .irq_enable   (irq_enable_reg),
    .events       (event_reg),
    .malformed    (malformed_reg),
    .counts       (count_reg)
);
