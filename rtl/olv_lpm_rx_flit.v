// Receive flit assembly and presentation

`include "olv_lpm_defs.vh"

// Data slots are written into the flit register, which is also the output
// register, one chunk group at a time through a clock gate per group. A flit
// is presented from the cycle after its last chunk is written. Receive ready
// is only an overflow check: while a presented flit is held, the register is
// not written and the flit being assembled is marked and dropped whole when it
// completes. A lost chunk marks its flit the same way, and a flush or DISABLED
// drops the flit in progress. A presented flit stays presented in every link
// state, DISABLED too, until receive ready takes it.
module olv_lpm_rx_flit #(
    parameter LANE_W = 320,
    parameter HAS_X2 = 1
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire [                      2:0] link_state,
    input  wire [`OLV_NUM_LANES*LANE_W-1:0] slot_data_n,
    input  wire [                      1:0] rx_width,
    input  wire [                      1:0] count_width,
    input  wire                             data_slot,
    input  wire                             lost_slot,
    input  wire                             flush,
    output wire                             flit_partial,
    output wire                             m_rx_valid,
    input  wire                             m_rx_ready,
    output wire [`OLV_NUM_LANES*LANE_W-1:0] m_rx_data,
    output wire                             rx_drop
);

  localparam NUM_LANES = `OLV_NUM_LANES;
  localparam NUM_GROUPS = NUM_LANES / 2;
  localparam GROUP_W = 2 * LANE_W;

  wire                  disabled;
  wire                  width_x8;
  wire                  width_x4;
  wire                  width_x2;
  wire                  count_x8;
  wire                  count_x4;
  wire                  count_x2;

  // assembly state
  reg  [           1:0] chunk_count;
  reg                   flit_marked;
  reg                   present_valid;
  reg                   drop_pulse;

  wire                  held;
  wire                  chunk;
  wire                  mark;
  wire                  last_chunk;
  wire                  write;
  wire                  complete;
  wire                  drop_complete;
  wire                  drop_flush;

  // chunk groups, inverted
  wire [NUM_GROUPS-1:0] group_enable;
  wire [NUM_GROUPS-1:0] group_clk;
  wire [   GROUP_W-1:0] group_source_0_n;
  wire [   GROUP_W-1:0] group_source_1_n;
  wire [   GROUP_W-1:0] group_source_2_n;
  wire [   GROUP_W-1:0] group_source_3_n;
  reg  [   GROUP_W-1:0] flit_group_0_n;
  reg  [   GROUP_W-1:0] flit_group_1_n;
  reg  [   GROUP_W-1:0] flit_group_2_n;
  reg  [   GROUP_W-1:0] flit_group_3_n;

  assign disabled = (link_state == `OLV_LINK_DISABLED);
  // The counting width differs from the receive width only after a lost
  // marker, when nothing is written. It comes late from the vote, so the
  // wide selects use the receive width.
  assign width_x8 = (rx_width == `OLV_WIDTH_X8);
  assign width_x4 = (rx_width == `OLV_WIDTH_X4);
  assign width_x2 = (rx_width == `OLV_WIDTH_X2) && (HAS_X2 != 0);
  assign count_x8 = (count_width == `OLV_WIDTH_X8);
  assign count_x4 = (count_width == `OLV_WIDTH_X4);
  assign count_x2 = (count_width == `OLV_WIDTH_X2) && (HAS_X2 != 0);

  // overflow and loss marking
  assign held = present_valid & ~m_rx_ready;
  assign chunk = data_slot | lost_slot;
  assign mark = flit_marked | held | lost_slot;
  assign last_chunk = count_x8 | (count_x4 & chunk_count[0]) | (count_x2 & (chunk_count == 2'd3));
  assign write = data_slot & ~mark & ~disabled;

  assign complete = chunk & last_chunk & ~flush & ~disabled;
  assign drop_complete = complete & mark;
  assign drop_flush = (flush | disabled) & ((chunk_count != 2'd0) | chunk);

  assign flit_partial = (chunk_count != 2'd0);

  // chunk count and drop mark
  always @(posedge clk) begin
    if (!rst_n) begin
      chunk_count <= 2'd0;
      flit_marked <= 1'b0;
    end else if (flush | disabled) begin
      chunk_count <= 2'd0;
      flit_marked <= 1'b0;
    end else if (chunk) begin
      chunk_count <= last_chunk ? 2'd0 : chunk_count + 2'd1;
      flit_marked <= mark & ~last_chunk;
    end
  end

  // presentation
  always @(posedge clk) begin
    if (!rst_n) begin
      present_valid <= 1'b0;
    end else if (complete & ~mark) begin
      present_valid <= 1'b1;
    end else if (m_rx_ready) begin
      present_valid <= 1'b0;
    end
  end

  // both outputs are low during reset, which is synchronous
  assign m_rx_valid = present_valid & rst_n;
  assign rx_drop    = drop_pulse & rst_n;

  // At most one flit ends dropped in a cycle, as a flush or DISABLED stops
  // any completion, so one pulse a cycle reports every drop.
  always @(posedge clk) begin
    if (!rst_n) begin
      drop_pulse <= 1'b0;
    end else begin
      drop_pulse <= drop_complete | drop_flush;
    end
  end

  // group write enables
  assign group_enable[0] = write & (width_x8 | (width_x4 & ~chunk_count[0]) |
      (width_x2 & (chunk_count == 2'd0)));
  assign group_enable[1] = write & (width_x8 | (width_x4 & ~chunk_count[0]) |
      (width_x2 & (chunk_count == 2'd1)));
  assign group_enable[2] = write & (width_x8 | (width_x4 & chunk_count[0]) |
      (width_x2 & (chunk_count == 2'd2)));
  assign group_enable[3] = write & (width_x8 | (width_x4 & chunk_count[0]) |
      (width_x2 & (chunk_count == 2'd3)));

  // group sources
  assign group_source_0_n = slot_data_n[0+:GROUP_W];
  assign group_source_1_n = width_x2 ? slot_data_n[0+:GROUP_W] : slot_data_n[GROUP_W+:GROUP_W];
  assign group_source_2_n = width_x8 ? slot_data_n[2*GROUP_W+:GROUP_W] : slot_data_n[0+:GROUP_W];
  assign group_source_3_n = width_x8 ? slot_data_n[3*GROUP_W+:GROUP_W] :
      (width_x4 ? slot_data_n[GROUP_W+:GROUP_W] : slot_data_n[0+:GROUP_W]);

  genvar group;
  generate
    for (group = 0; group < NUM_GROUPS; group = group + 1) begin : g_gate
      olv_lpm_clock_gate u_gate (
          .clk      (clk),
          .enable   (group_enable[group]),
          .gated_clk(group_clk[group])
      );
    end
  endgenerate

  // Flit register, not reset. It stores the complement, because the
  // library's flops only have an inverted output, which then drives the port.
  always @(posedge group_clk[0]) begin
    flit_group_0_n <= group_source_0_n;
  end

  always @(posedge group_clk[1]) begin
    flit_group_1_n <= group_source_1_n;
  end

  always @(posedge group_clk[2]) begin
    flit_group_2_n <= group_source_2_n;
  end

  always @(posedge group_clk[3]) begin
    flit_group_3_n <= group_source_3_n;
  end

  assign m_rx_data = ~{flit_group_3_n, flit_group_2_n, flit_group_1_n, flit_group_0_n};

endmodule
