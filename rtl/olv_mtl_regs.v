// Olivares-MTL register file

`include "olv_mtl_defs.vh"

// APB3 slave with the enables, the completer aperture, the timeout and packer
// settings, status, interrupts and the event counters. Every access completes
// in its access phase, and read data is a plain mux of the registers. Events
// are registered on the way in, so a counter or an IRQ_STATUS bit moves one
// cycle after its event reaches the file, and the units' late paths end here.

module olv_mtl_regs #(
    parameter NUM_TAGS  = 256,
    parameter ID_W      = 10,
    parameter CPL_DEPTH = 64
) (
    input wire clk,
    input wire rst_n,

    // APB3 slave
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [11:0] s_apb_paddr,
    input  wire [31:0] s_apb_pwdata,
    output reg  [31:0] s_apb_prdata,
    output wire        s_apb_pready,
    output wire        s_apb_pslverr,
    output wire        irq,

    // configuration
    output wire                             cfg_req_enable,
    output wire                             cfg_cpl_enable,
    output wire [`OLV_MTL_BLOCK_ADDR_W-1:0] cfg_aperture_base,
    output wire [`OLV_MTL_BLOCK_ADDR_W-1:0] cfg_aperture_limit,
    output wire [      `OLV_MTL_TICK_W-1:0] cfg_tick,
    output wire [     `OLV_MTL_LIMIT_W-1:0] cfg_limit,
    output wire [ `OLV_MTL_PACK_WAIT_W-1:0] cfg_pack_wait,

    // status
    input wire tl_up,
    input wire req_busy,
    input wire cpl_busy,
    input wire cpl_mem_ready,

    // events
    input wire [`OLV_MTL_NUM_CNT-1:0] events,
    input wire [ `OLV_MTL_NUM_VC-1:0] malformed
);

  localparam BLOCK_ADDR_W = `OLV_MTL_BLOCK_ADDR_W;
  localparam HI_W = BLOCK_ADDR_W - 32;
  localparam TICK_W = `OLV_MTL_TICK_W;
  localparam LIMIT_W = `OLV_MTL_LIMIT_W;
  localparam PACK_WAIT_W = `OLV_MTL_PACK_WAIT_W;
  localparam IRQ_W = `OLV_MTL_IRQ_W;
  localparam NUM_CNT = `OLV_MTL_NUM_CNT;
  localparam CNT_W = `OLV_MTL_CNT_W;

  // capabilities of the build
  localparam integer TAG_BITS = $clog2(NUM_TAGS);
  localparam integer ID_W_VALUE = ID_W;
  localparam integer CPL_DEPTH_VALUE = CPL_DEPTH;
  localparam [3:0] CAP_TAGS = TAG_BITS[3:0];
  localparam [4:0] CAP_ID_W = ID_W_VALUE[4:0];
  localparam [7:0] CAP_CPL_DEPTH = CPL_DEPTH_VALUE[7:0];

  function [11:0] counter_addr;
    input [9:0] index;
    begin
      counter_addr = `OLV_MTL_A_CNT_BAD_REQUEST + {index, 2'b00};
    end
  endfunction

  // APB decode
  wire [11:0] addr;
  wire        access;
  wire        write;
  reg         mapped;

  // byte address bits 1:0 are unused
  wire        unused_apb_bits = ^s_apb_paddr[1:0];

  assign addr   = {s_apb_paddr[11:2], 2'b00};
  assign access = s_apb_psel & s_apb_penable;
  assign write  = access & s_apb_pwrite;

  always @(*) begin
    case (addr)
      `OLV_MTL_A_ID, `OLV_MTL_A_CAP, `OLV_MTL_A_CTRL, `OLV_MTL_A_STATUS, `OLV_MTL_A_IRQ_STATUS,
      `OLV_MTL_A_IRQ_ENABLE, `OLV_MTL_A_APERTURE_BASE_LO, `OLV_MTL_A_APERTURE_BASE_HI,
      `OLV_MTL_A_APERTURE_LIMIT_LO, `OLV_MTL_A_APERTURE_LIMIT_HI, `OLV_MTL_A_TIMEOUT,
      `OLV_MTL_A_PACK_WAIT, `OLV_MTL_A_CNT_BAD_REQUEST, `OLV_MTL_A_CNT_LINK_DOWN,
      `OLV_MTL_A_CNT_TIMEOUT, `OLV_MTL_A_CNT_LATE_RESPONSE, `OLV_MTL_A_CNT_BAD_RESPONSE,
      `OLV_MTL_A_CNT_ADDRESS_ERROR, `OLV_MTL_A_CNT_MEMORY_ERROR, `OLV_MTL_A_CNT_MALFORMED,
      `OLV_MTL_A_CNT_FLUSH, `OLV_MTL_A_CNT_REQUEST, `OLV_MTL_A_CNT_RESPONSE,
      `OLV_MTL_A_CNT_COMPLETION:
      mapped = 1'b1;
      default: mapped = 1'b0;
    endcase
  end

  // Ready follows reset directly, so that an access in the first cycle after
  // reset completes at once.
  assign s_apb_pready  = rst_n & access;
  assign s_apb_pslverr = rst_n & access & ~mapped;

  wire wr_ctrl = write & (addr == `OLV_MTL_A_CTRL);
  wire wr_irq_status = write & (addr == `OLV_MTL_A_IRQ_STATUS);
  wire wr_irq_enable = write & (addr == `OLV_MTL_A_IRQ_ENABLE);
  wire wr_base_lo = write & (addr == `OLV_MTL_A_APERTURE_BASE_LO);
  wire wr_base_hi = write & (addr == `OLV_MTL_A_APERTURE_BASE_HI);
  wire wr_limit_lo = write & (addr == `OLV_MTL_A_APERTURE_LIMIT_LO);
  wire wr_limit_hi = write & (addr == `OLV_MTL_A_APERTURE_LIMIT_HI);
  wire wr_timeout = write & (addr == `OLV_MTL_A_TIMEOUT);
  wire wr_pack_wait = write & (addr == `OLV_MTL_A_PACK_WAIT);

  // control
  reg  req_enable_reg;
  reg  cpl_enable_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      req_enable_reg <= 1'b0;
      cpl_enable_reg <= 1'b0;
    end else if (wr_ctrl) begin
      req_enable_reg <= s_apb_pwdata[0];
      cpl_enable_reg <= s_apb_pwdata[1];
    end
  end

  assign cfg_req_enable = req_enable_reg;
  assign cfg_cpl_enable = cpl_enable_reg;

  // aperture, block addresses split over LO and HI words
  reg [BLOCK_ADDR_W-1:0] base_reg;
  reg [BLOCK_ADDR_W-1:0] limit_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      base_reg  <= {BLOCK_ADDR_W{1'b0}};
      limit_reg <= {BLOCK_ADDR_W{1'b0}};
    end else begin
      if (wr_base_lo) begin
        base_reg[31:0] <= s_apb_pwdata;
      end
      if (wr_base_hi) begin
        base_reg[BLOCK_ADDR_W-1:32] <= s_apb_pwdata[HI_W-1:0];
      end
      if (wr_limit_lo) begin
        limit_reg[31:0] <= s_apb_pwdata;
      end
      if (wr_limit_hi) begin
        limit_reg[BLOCK_ADDR_W-1:32] <= s_apb_pwdata[HI_W-1:0];
      end
    end
  end

  assign cfg_aperture_base  = base_reg;
  assign cfg_aperture_limit = limit_reg;

  // timeout and packer settings
  reg [     TICK_W-1:0] tick_reg;
  reg [    LIMIT_W-1:0] limit_ticks_reg;
  reg [PACK_WAIT_W-1:0] pack_wait_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tick_reg        <= `OLV_MTL_TICK_RESET;
      limit_ticks_reg <= `OLV_MTL_LIMIT_RESET;
      pack_wait_reg   <= `OLV_MTL_PACK_WAIT_RESET;
    end else begin
      if (wr_timeout) begin
        tick_reg        <= s_apb_pwdata[TICK_W-1:0];
        limit_ticks_reg <= s_apb_pwdata[TICK_W+LIMIT_W-1:TICK_W];
      end
      if (wr_pack_wait) begin
        pack_wait_reg <= s_apb_pwdata[PACK_WAIT_W-1:0];
      end
    end
  end

  assign cfg_tick      = tick_reg;
  assign cfg_limit     = limit_ticks_reg;
  assign cfg_pack_wait = pack_wait_reg;

  // events in
  reg [`OLV_MTL_NUM_CNT-1:0] event_reg;
  reg [ `OLV_MTL_NUM_VC-1:0] malformed_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      event_reg     <= {`OLV_MTL_NUM_CNT{1'b0}};
      malformed_reg <= {`OLV_MTL_NUM_VC{1'b0}};
    end else begin
      event_reg     <= events;
      malformed_reg <= malformed;
    end
  end

  // interrupts
  wire [IRQ_W-1:0] irq_event;
  reg  [IRQ_W-1:0] irq_status_reg;
  reg  [IRQ_W-1:0] irq_status_next;
  reg  [IRQ_W-1:0] irq_enable_reg;

  assign irq_event[`OLV_MTL_IRQ_TIMEOUT] = event_reg[`OLV_MTL_E_TIMEOUT];
  assign irq_event[`OLV_MTL_IRQ_BAD_RESPONSE] = event_reg[`OLV_MTL_E_BAD_RESPONSE];
  assign irq_event[`OLV_MTL_IRQ_MALFORMED] = event_reg[`OLV_MTL_E_MALFORMED];
  assign irq_event[`OLV_MTL_IRQ_FLUSH] = event_reg[`OLV_MTL_E_FLUSH];

  // a new event beats a clear of the same bit
  always @(*) begin
    irq_status_next = irq_status_reg;
    if (wr_irq_status) begin
      irq_status_next = irq_status_reg & ~s_apb_pwdata[IRQ_W-1:0];
    end
    irq_status_next = irq_status_next | irq_event;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_status_reg <= {IRQ_W{1'b0}};
      irq_enable_reg <= {IRQ_W{1'b0}};
    end else begin
      irq_status_reg <= irq_status_next;
      if (wr_irq_enable) begin
        irq_enable_reg <= s_apb_pwdata[IRQ_W-1:0];
      end
    end
  end

  assign irq = rst_n & (|(irq_status_reg & irq_enable_reg));

  // event counters, saturating, cleared by any write
  //
  // CNT_MALFORMED takes one per VC, so it can step by two. Every other
  // counter steps by its event bit. A clear that meets a step leaves the
  // step, so no event is lost.
  reg     [    NUM_CNT*2-1:0] count_step;
  reg     [      NUM_CNT-1:0] count_clear;
  reg     [NUM_CNT*CNT_W-1:0] count_reg;
  reg     [NUM_CNT*CNT_W-1:0] count_next;
  reg     [          CNT_W:0] count_sum;
  integer                     counter;

  always @(*) begin
    for (counter = 0; counter < NUM_CNT; counter = counter + 1) begin
      count_step[counter*2+:2] = {1'b0, event_reg[counter]};
      if (counter == `OLV_MTL_E_MALFORMED) begin
        count_step[counter*2+:2] = {1'b0, malformed_reg[0]} + {1'b0, malformed_reg[1]};
      end
      count_clear[counter] = write && addr == counter_addr(counter[9:0]);
      count_sum = {1'b0, count_reg[counter*CNT_W+:CNT_W]} + {{(CNT_W - 1) {1'b0}}, count_step[counter*2+:2]};
      if (count_clear[counter]) begin
        count_next[counter*CNT_W+:CNT_W] = {{(CNT_W - 2) {1'b0}}, count_step[counter*2+:2]};
      end else if (count_sum[CNT_W]) begin
        count_next[counter*CNT_W+:CNT_W] = {CNT_W{1'b1}};
      end else begin
        count_next[counter*CNT_W+:CNT_W] = count_sum[CNT_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= {NUM_CNT * CNT_W{1'b0}};
    end else begin
      count_reg <= count_next;
    end
  end

  // read-only words
  wire [31:0] cap_word;
  wire [31:0] status_word;

  assign cap_word = {15'd0, CAP_CPL_DEPTH, CAP_ID_W, CAP_TAGS};

  assign status_word = {28'd0, cpl_busy, req_busy, cpl_mem_ready, tl_up};

  // read data, zero for unmapped words
  reg [CNT_W-1:0] count_word;

  always @(*) begin
    count_word = {CNT_W{1'b0}};
    for (counter = 0; counter < NUM_CNT; counter = counter + 1) begin
      if (addr == counter_addr(counter[9:0])) begin
        count_word = count_reg[counter*CNT_W+:CNT_W];
      end
    end
  end

  always @(*) begin
    case (addr)
      `OLV_MTL_A_ID: s_apb_prdata = `OLV_MTL_ID_VALUE;
      `OLV_MTL_A_CAP: s_apb_prdata = cap_word;
      `OLV_MTL_A_CTRL: s_apb_prdata = {30'd0, cpl_enable_reg, req_enable_reg};
      `OLV_MTL_A_STATUS: s_apb_prdata = status_word;
      `OLV_MTL_A_IRQ_STATUS: s_apb_prdata = {{(32 - IRQ_W) {1'b0}}, irq_status_reg};
      `OLV_MTL_A_IRQ_ENABLE: s_apb_prdata = {{(32 - IRQ_W) {1'b0}}, irq_enable_reg};
      `OLV_MTL_A_APERTURE_BASE_LO: s_apb_prdata = base_reg[31:0];
      `OLV_MTL_A_APERTURE_BASE_HI:
      s_apb_prdata = {{(32 - HI_W) {1'b0}}, base_reg[BLOCK_ADDR_W-1:32]};
      `OLV_MTL_A_APERTURE_LIMIT_LO: s_apb_prdata = limit_reg[31:0];
      `OLV_MTL_A_APERTURE_LIMIT_HI:
      s_apb_prdata = {{(32 - HI_W) {1'b0}}, limit_reg[BLOCK_ADDR_W-1:32]};
      `OLV_MTL_A_TIMEOUT:
      s_apb_prdata = {{(32 - TICK_W - LIMIT_W) {1'b0}}, limit_ticks_reg, tick_reg};
      `OLV_MTL_A_PACK_WAIT: s_apb_prdata = {{(32 - PACK_WAIT_W) {1'b0}}, pack_wait_reg};
      default: s_apb_prdata = {{(32 - CNT_W) {1'b0}}, count_word};
    endcase
  end

endmodule
