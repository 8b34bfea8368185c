// Olivares-RPL one-hot write decode of a valid-bit array

module olv_rpl_write_decode #(
    parameter WIDTH = 256
) (
    input  wire                     write,
    input  wire [$clog2(WIDTH)-1:0] index,
    output wire [        WIDTH-1:0] mask
);

  localparam INDEX_W = $clog2(WIDTH);
  localparam COLUMN = 16;
  localparam COLUMN_W = 4;
  localparam ROWS = WIDTH / COLUMN;

  // The bit written is decoded in rows and columns of 16. The write strobe
  // comes late in the cycle, so it gates only the rows, not every bit.
  wire [  ROWS-1:0] row_select = {{(ROWS - 1) {1'b0}}, write} << index[INDEX_W-1:COLUMN_W];
  wire [COLUMN-1:0] column_select = {{(COLUMN - 1) {1'b0}}, 1'b1} << index[COLUMN_W-1:0];

  genvar row;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      assign mask[row*COLUMN+:COLUMN] = column_select & {COLUMN{row_select[row]}};
    end
  endgenerate

endmodule
