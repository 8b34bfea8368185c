// Formal harness of the receive flit assembly

`include "olv_lpm_defs.vh"

module rx_assembly #(
    parameter LANE_W = 40
) (
    input wire                             clk,
    input wire                             rst_n,
    input wire [                      2:0] link_state,
    input wire [`OLV_NUM_LANES*LANE_W-1:0] slot_data_n,
    input wire [                      1:0] rx_width,
    input wire [                      1:0] count_width,
    input wire                             data_slot,
    input wire                             lost_slot,
    input wire                             flush,
    input wire                             m_rx_ready,
    input wire                             pick
);

  localparam NUM_LANES = `OLV_NUM_LANES;

  wire                        flit_partial;
  wire                        m_rx_valid;
  wire [NUM_LANES*LANE_W-1:0] m_rx_data;
  wire                        rx_drop;

  olv_lpm_rx_flit #(
      .LANE_W(LANE_W),
      .HAS_X2(1)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .link_state  (link_state),
      .slot_data_n (slot_data_n),
      .rx_width    (rx_width),
      .count_width (count_width),
      .data_slot   (data_slot),
      .lost_slot   (lost_slot),
      .flush       (flush),
      .flit_partial(flit_partial),
      .m_rx_valid  (m_rx_valid),
      .m_rx_ready  (m_rx_ready),
      .m_rx_data   (m_rx_data),
      .rx_drop     (rx_drop)
  );

  // The flit register runs on gated clocks, so the proof models the clock
  // as an input that toggles on every solver step. Flops take their inputs
  // from the step with the clock low, so the inputs are constrained and the
  // properties checked there.
  formal_clock u_clock (.clk(clk));
  wire sample = !clk;

  // reset in the first cycle
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started && sample) assume (!rst_n);

  // Slot decode and deskew guarantees:
  // - a data slot has a receive width, counts at it, and is not also lost,
  // - a lost chunk has a counting width,
  // - no slot and no flush while DISABLED,
  // - both widths change only where no flit is in progress (a marker or a
  //   training alignment, which flushes, or DISABLED).
  wire disabled = (link_state == `OLV_LINK_DISABLED);
  reg [1:0] last_rx_width;
  reg [1:0] last_count_width;
  always @(posedge clk) begin
    last_rx_width    <= rx_width;
    last_count_width <= count_width;
  end

  always @(*) if (sample) begin
    assume (link_state <= `OLV_LINK_DOWN);
    if (data_slot) assume (rx_width != `OLV_WIDTH_NONE && count_width == rx_width && !lost_slot);
    if (lost_slot) assume (count_width != `OLV_WIDTH_NONE);
    if (disabled) assume (!data_slot && !lost_slot && !flush);
    if (started && (rx_width != last_rx_width || count_width != last_count_width))
      assume (!flit_partial);
  end

  // chunks per flit at the counting width
  reg [2:0] slots_per_flit;
  reg [3:0] lanes;
  always @(*) begin
    case (count_width)
      `OLV_WIDTH_X8: slots_per_flit = 3'd1;
      `OLV_WIDTH_X4: slots_per_flit = 3'd2;
      default:       slots_per_flit = 3'd4;
    endcase
    case (rx_width)
      `OLV_WIDTH_X8: lanes = 4'd8;
      `OLV_WIDTH_X4: lanes = 4'd4;
      default:       lanes = 4'd2;
    endcase
  end

  // flit boundaries, counted here
  wire       chunk = data_slot || lost_slot;
  wire       flushing = flush || disabled;
  reg  [2:0] position = 3'd0;
  wire       last = chunk && (position + 3'd1 == {1'b0, slots_per_flit});
  wire       held = m_rx_valid && !m_rx_ready;
  reg        marked = 1'b0;
  wire       ends_whole = last && !flushing && !marked && !held && !lost_slot;
  wire       ends_dropped = (last && !flushing && (marked || held || lost_slot)) ||
      (flushing && (position != 3'd0 || chunk));

  // The presented flit, which DISABLED does not drop, and the drop owed on
  // ll_rx_drop. At most one flit ends dropped in a cycle.
  reg        presented = 1'b0;
  reg        owed = 1'b0;
  reg        last_disabled = 1'b0;
  reg        last_whole = 1'b0;

  always @(posedge clk) begin
    last_disabled <= rst_n && disabled;
    last_whole    <= rst_n && ends_whole;
    if (!rst_n) begin
      position  <= 3'd0;
      marked    <= 1'b0;
      presented <= 1'b0;
      owed      <= 1'b0;
    end else begin
      if (flushing) begin
        position <= 3'd0;
        marked   <= 1'b0;
      end else if (chunk) begin
        position <= last ? 3'd0 : position + 3'd1;
        marked   <= !last && (marked || held || lost_slot);
      end
      if (ends_whole) presented <= 1'b1;
      else if (m_rx_ready) presented <= 1'b0;
      owed <= ends_dropped;
    end
  end

  // watched flit, chunk and bit, all chosen by the solver
  // Both hold their first value, which the solver chooses.
  reg [2:0] watch_chunk;
  reg [5:0] watch_bit;
  always @(posedge clk) begin
    watch_chunk <= watch_chunk;
    watch_bit   <= watch_bit;
  end
  always @(*) assume (watch_bit < LANE_W);

  reg        watching = 1'b0;
  reg        watch_marked = 1'b0;
  reg        watch_value;
  reg        watch_shown = 1'b0;
  reg        watch_gone = 1'b0;
  wire [5:0] first_chunk = position * lanes;
  wire       watch_here = (watch_chunk >= first_chunk) && (watch_chunk < first_chunk + lanes);
  wire [2:0] watch_lane = watch_chunk - first_chunk[2:0];
  reg        slot_bit;
  reg        shown_bit;
  reg  [1:0] watch_width;
  integer    pick_lane;
  integer    pick_bit;

  // explicit selects, so that no index falls outside a vector
  always @(*) begin
    slot_bit  = 1'b0;
    shown_bit = 1'b0;
    for (pick_lane = 0; pick_lane < NUM_LANES; pick_lane = pick_lane + 1) begin
      for (pick_bit = 0; pick_bit < LANE_W; pick_bit = pick_bit + 1) begin
        if (watch_lane == pick_lane && watch_bit == pick_bit)
          slot_bit = !slot_data_n[pick_lane*LANE_W+pick_bit];
        if (watch_chunk == pick_lane && watch_bit == pick_bit)
          shown_bit = m_rx_data[pick_lane*LANE_W+pick_bit];
      end
    end
  end
  reg        last_shown_bit;
  reg        last_held = 1'b0;

  always @(posedge clk) begin
    last_shown_bit <= shown_bit;
    last_held      <= rst_n && held;
    watch_gone     <= 1'b0;
    if (!rst_n) begin
      watching    <= 1'b0;
      watch_shown <= 1'b0;
    end else begin
      if (!watching && !watch_shown && pick && chunk && position == 3'd0 && !flushing) begin
        watching     <= !last;
        watch_marked <= !last && (held || lost_slot);
        watch_shown  <= ends_whole;
        watch_gone   <= last && !ends_whole;
        watch_width  <= rx_width;
        if (watch_here) watch_value <= slot_bit;
      end else if (watching) begin
        if (flushing || last) begin
          watching    <= 1'b0;
          watch_shown <= ends_whole;
          watch_gone  <= !ends_whole;
        end else if (chunk) begin
          watch_marked <= watch_marked || held || lost_slot;
        end
        if (chunk && watch_here) watch_value <= slot_bit;
      end else if (watch_shown && m_rx_ready) begin
        watch_shown <= 1'b0;
      end
    end
  end

  // the watched flit held in DISABLED, and first presented there, for the covers
  reg watch_disabled = 1'b0;
  reg watch_first = 1'b0;
  always @(posedge clk) begin
    if (!rst_n || !watch_shown || m_rx_ready) begin
      watch_disabled <= 1'b0;
      watch_first    <= 1'b0;
    end else if (disabled) begin
      watch_disabled <= 1'b1;
      if (!last_disabled && last_whole) watch_first <= 1'b1;
    end
  end

  always @(*) begin
    if (started && rst_n && sample) begin
      // the assembly agrees on the flit boundaries
      assert (flit_partial == (position != 3'd0));

      // a whole flit is presented until taken, in every link state, and only then
      assert (m_rx_valid == presented);

      // in DISABLED a flit is newly presented only in the first cycle
      if (disabled && m_rx_valid && !last_held) assert (!last_disabled && last_whole);

      // a presented flit holds every chunk of the one watched, in place
      if (watch_shown) assert (shown_bit == watch_value);

      // the chunk watched stays in the register once written
      if (watching && !watch_marked && watch_chunk < first_chunk) assert (shown_bit == watch_value);

      // the assembly state matches the flits counted here
      assert (dut.chunk_count == position && dut.flit_marked == marked);
      assert (dut.present_valid == presented);
      assert (dut.drop_pulse == owed);
      assert (position < {1'b0, slots_per_flit});
      if (position == 3'd0) assert (!marked);
      if (watching) assert (position != 3'd0 && marked == watch_marked && rx_width == watch_width);
      if (watch_shown) assert (presented && !watching);

      // a flit dropped is never presented
      if (watch_gone) assert (!m_rx_valid || last_held);

      // a held flit stays presented and unchanged
      if (last_held) assert (m_rx_valid && shown_bit == last_shown_bit);

      // one drop pulse in the cycle after each flit dropped, none other
      assert (rx_drop == owed);
    end
  end

  always @(*) begin
    if (started && rst_n && sample) begin
      cover (watch_shown && watch_width == `OLV_WIDTH_X2 && m_rx_ready);
      cover (watch_shown && watch_width == `OLV_WIDTH_X4 && last_held);
      cover (watch_gone && held);

      // the watched flit held across DISABLED, then taken in it or after it
      cover (m_rx_valid && watch_shown && watch_disabled && disabled && m_rx_ready);
      cover (m_rx_valid && watch_shown && watch_disabled && !disabled && m_rx_ready);

      // first presented in the first DISABLED cycle, taken after DISABLED
      cover (m_rx_valid && watch_shown && watch_first && !disabled && m_rx_ready);
    end
  end

endmodule

// Ports of formal_clock, whose body is read from formal_clock.v, because the
// global clock it uses is only known to that reader.
module formal_clock (
    input wire clk
);
endmodule
