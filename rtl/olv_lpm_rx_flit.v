// Receive flit assembly and presentation

`include "olv_lpm_defs.vh"

// Data slots are written into the flit register, which is also the output
// register, one chunk group at a time through a clock gate per group. A flit
// is presented from the cycle after its last chunk is written. Receive ready
// is only an overflow check: while a presented flit is held, the register is
// not written and the flit being assembled is marked and dropped whole when it
// completes. An abort drops the flit in progress.
module olv_lpm_rx_flit #(
    parameter LANE_W = 320,
    parameter HAS_X2 = 1
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire [                      2:0] link_state,
    input  wire [`OLV_NUM_LANES*LANE_W-1:0] slot_data,
    input  wire [                      1:0] rx_width,
    input  wire                             data_slot,
    input  wire                             ctrl_slot,
    input  wire                             abort,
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

  // assembly state
  reg  [           1:0] chunk_count;
  reg                   flit_marked;
  reg                   present_valid;
  reg  [           1:0] drop_backlog;
  reg                   drop_pulse;

  wire                  held;
  wire                  mark;
  wire                  last_chunk;
  wire                  write;
  wire                  complete;
  wire                  drop_complete;
  wire                  drop_abort;
  wire                  drop_present;
  wire [           1:0] drops_now;
  wire [           2:0] drops_total;

  // chunk groups
  wire [NUM_GROUPS-1:0] group_enable;
  wire [NUM_GROUPS-1:0] group_clk;
  wire [   GROUP_W-1:0] group_source_0;
  wire [   GROUP_W-1:0] group_source_1;
  wire [   GROUP_W-1:0] group_source_2;
  wire [   GROUP_W-1:0] group_source_3;
  reg  [   GROUP_W-1:0] flit_group_0;
  reg  [   GROUP_W-1:0] flit_group_1;
  reg  [   GROUP_W-1:0] flit_group_2;
  reg  [   GROUP_W-1:0] flit_group_3;

  assign disabled = (link_state == `OLV_LINK_DISABLED);
  assign width_x8 = (rx_width == `OLV_WIDTH_X8);
  assign width_x4 = (rx_width == `OLV_WIDTH_X4);
  assign width_x2 = (rx_width == `OLV_WIDTH_X2) && (HAS_X2 != 0);

  // overflow marking
  assign held = present_valid & ~m_rx_ready;
  assign mark = flit_marked | held;
  assign last_chunk = width_x8 | (width_x4 & chunk_count[0]) | (width_x2 & (chunk_count == 2'd3));
  assign write = data_slot & ~mark & ~disabled;

  assign complete = data_slot & last_chunk & ~abort & ~disabled;
  assign drop_complete = complete & mark;
  assign drop_abort = (abort | disabled) & ((chunk_count != 2'd0) | data_slot);
  assign drop_present = disabled & present_valid;
  assign drops_now = {1'b0, drop_complete | drop_abort} + {1'b0, drop_present};
  assign drops_total = {1'b0, drop_backlog} + {1'b0, drops_now};

  assign flit_partial = (chunk_count != 2'd0);

  // chunk count and drop mark
  always @(posedge clk) begin
    if (!rst_n) begin
      chunk_count <= 2'd0;
      flit_marked <= 1'b0;
    end else if (abort | disabled | ctrl_slot) begin
      chunk_count <= 2'd0;
      flit_marked <= 1'b0;
    end else if (data_slot) begin
      chunk_count <= last_chunk ? 2'd0 : chunk_count + 2'd1;
      flit_marked <= mark & ~last_chunk;
    end
  end

  // presentation
  always @(posedge clk) begin
    if (!rst_n) begin
      present_valid <= 1'b0;
    end else if (disabled) begin
      present_valid <= 1'b0;
    end else if (complete & ~mark) begin
      present_valid <= 1'b1;
    end else if (m_rx_ready) begin
      present_valid <= 1'b0;
    end
  end

  // both outputs are low during reset, which is synchronous
  assign m_rx_valid = present_valid & ~disabled & rst_n;
  assign rx_drop    = drop_pulse & rst_n;

  // drop pulses, one per cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      drop_pulse   <= 1'b0;
      drop_backlog <= 2'd0;
    end else begin
      drop_pulse   <= (drops_total != 3'd0);
      drop_backlog <= (drops_total == 3'd0) ? 2'd0 : drops_total[1:0] - 2'd1;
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
  assign group_source_0 = slot_data[0+:GROUP_W];
  assign group_source_1 = width_x2 ? slot_data[0+:GROUP_W] : slot_data[GROUP_W+:GROUP_W];
  assign group_source_2 = width_x8 ? slot_data[2*GROUP_W+:GROUP_W] : slot_data[0+:GROUP_W];
  assign group_source_3 = width_x8 ? slot_data[3*GROUP_W+:GROUP_W] :
      (width_x4 ? slot_data[GROUP_W+:GROUP_W] : slot_data[0+:GROUP_W]);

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

  // flit register, not reset
  always @(posedge group_clk[0]) begin
    flit_group_0 <= group_source_0;
  end

  always @(posedge group_clk[1]) begin
    flit_group_1 <= group_source_1;
  end

  always @(posedge group_clk[2]) begin
    flit_group_2 <= group_source_2;
  end

  always @(posedge group_clk[3]) begin
    flit_group_3 <= group_source_3;
  end

  assign m_rx_data = {flit_group_3, flit_group_2, flit_group_1, flit_group_0};

endmodule
