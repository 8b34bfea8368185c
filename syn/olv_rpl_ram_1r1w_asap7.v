// One-read one-write RAM wrapper, ASAP7 fakeregfile macros for synthesis

module olv_rpl_ram_1r1w #(
    parameter DEPTH = 128,
    parameter WIDTH = 32
) (
    input  wire                     clk,
    input  wire                     wr_en,
    input  wire [$clog2(DEPTH)-1:0] wr_addr,
    input  wire [        WIDTH-1:0] wr_data,
    input  wire                     rd_en,
    input  wire [$clog2(DEPTH)-1:0] rd_addr,
    output wire [        WIDTH-1:0] rd_data
);

  localparam ADDR_W = $clog2(DEPTH);

  // macro shape: 64 words up to a depth of 64, else banks of 128 words
  localparam MACRO_DEPTH = DEPTH <= 64 ? 64 : 128;
  localparam MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam MACRO_WIDTH = 64;
  localparam COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam BANK_W = BANKS > 1 ? $clog2(BANKS) : 1;
  localparam FULL_W = MACRO_ADDR_W + BANK_W;
  localparam PADDED_W = COLUMNS * MACRO_WIDTH;

  // Read data held between reads
  //
  // As in the one-port mapping, the last read address is read again in every
  // cycle without a read, because the macro's output is not held. A write to
  // that address changes the word, so rd_data is then not valid in the next
  // cycle. The receive buffer never writes the slot it presents. We don't
  // skip the re-read on such a write: that would put the received flit's
  // write decision on every read enable.
  reg [ADDR_W-1:0] held_addr;

  always @(posedge clk) begin
    if (rd_en) begin
      held_addr <= rd_addr;
    end
  end

  wire [  ADDR_W-1:0] read_addr = rd_en ? rd_addr : held_addr;
  wire [  FULL_W-1:0] read_full = {{(FULL_W - ADDR_W) {1'b0}}, read_addr};
  wire [  FULL_W-1:0] write_full = {{(FULL_W - ADDR_W) {1'b0}}, wr_addr};
  wire [  BANK_W-1:0] read_bank = read_full[FULL_W-1:MACRO_ADDR_W];
  wire [  BANK_W-1:0] write_bank = write_full[FULL_W-1:MACRO_ADDR_W];
  wire [PADDED_W-1:0] write_word = {{(PADDED_W - WIDTH) {1'b0}}, wr_data};

  // bank of the last read, for the output mux
  reg  [  BANK_W-1:0] bank_reg;

  always @(posedge clk) begin
    bank_reg <= read_bank;
  end

  // macro array; the write mask is unused
  wire [PADDED_W-1:0] bank_data[0:BANKS-1];

  genvar b, c;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      for (c = 0; c < COLUMNS; c = c + 1) begin : g_column
        if (MACRO_DEPTH == 64) begin : g_64
          fakeregfile_64x64 u_ram (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (read_bank == b),
              .raddr_in (read_full[MACRO_ADDR_W-1:0]),
              .rdata_out(bank_data[b][c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wen_in   (wr_en && write_bank == b),
              .waddr_in (write_full[MACRO_ADDR_W-1:0]),
              .wdata_in (write_word[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end else begin : g_128
          fakeregfile_128x64 u_ram (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (read_bank == b),
              .raddr_in (read_full[MACRO_ADDR_W-1:0]),
              .rdata_out(bank_data[b][c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wen_in   (wr_en && write_bank == b),
              .waddr_in (write_full[MACRO_ADDR_W-1:0]),
              .wdata_in (write_word[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end
      end
    end
  endgenerate

  wire [PADDED_W-1:0] read_word;

  generate
    if (BANKS == 1) begin : g_one_bank
      assign read_word = bank_data[0];
    end else begin : g_banks
      assign read_word = bank_data[bank_reg];
    end
  endgenerate

  assign rd_data = read_word[WIDTH-1:0];

endmodule
