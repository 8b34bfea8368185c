// One-port RAM wrapper, ASAP7 fakeram7 macros for synthesis

module olv_rpl_ram_1p #(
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

  // macro shape: 64 words up to a depth of 64, else banks of 256 words
  localparam MACRO_DEPTH = DEPTH <= 64 ? 64 : 256;
  localparam MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam MACRO_WIDTH = 256;
  localparam COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam BANK_W = BANKS > 1 ? $clog2(BANKS) : 1;
  localparam FULL_W = MACRO_ADDR_W + BANK_W;
  localparam PADDED_W = COLUMNS * MACRO_WIDTH;

  // Read data held between reads
  //
  // The macro's read data is not held: its Liberty gives no function and the
  // platform's model drives x on a cycle without chip enable. We re-read the
  // last read address in every cycle without an access, which costs the
  // address register and its mux, not a register of the full width. A write
  // takes the port, so rd_data is not valid in the cycle after a write. The
  // replay unit never writes while its read flit is presented.
  reg [ADDR_W-1:0] held_addr;

  always @(posedge clk) begin
    if (rd_en) begin
      held_addr <= rd_addr;
    end
  end

  wire [  ADDR_W-1:0] address = wr_en ? wr_addr : rd_en ? rd_addr : held_addr;
  wire [  FULL_W-1:0] address_full = {{(FULL_W - ADDR_W) {1'b0}}, address};
  wire [  BANK_W-1:0] bank = address_full[FULL_W-1:MACRO_ADDR_W];
  wire [PADDED_W-1:0] write_word = {{(PADDED_W - WIDTH) {1'b0}}, wr_data};

  // bank of the last access, for the output mux
  reg  [  BANK_W-1:0] bank_reg;

  always @(posedge clk) begin
    bank_reg <= bank;
  end

  // macro array
  wire [PADDED_W-1:0] bank_data[0:BANKS-1];

  genvar b, c;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      for (c = 0; c < COLUMNS; c = c + 1) begin : g_column
        if (MACRO_DEPTH == 64) begin : g_64
          fakeram7_64x256 u_ram (
              .clk    (clk),
              .ce_in  (bank == b),
              .we_in  (wr_en),
              .addr_in(address_full[MACRO_ADDR_W-1:0]),
              .wd_in  (write_word[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (bank_data[b][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_256
          fakeram7_256x256 u_ram (
              .clk    (clk),
              .ce_in  (bank == b),
              .we_in  (wr_en),
              .addr_in(address_full[MACRO_ADDR_W-1:0]),
              .wd_in  (write_word[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (bank_data[b][c*MACRO_WIDTH+:MACRO_WIDTH])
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
