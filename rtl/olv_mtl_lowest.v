// Olivares-MTL lowest set bit of a vector, one-hot and as a number

module olv_mtl_lowest #(
    parameter WIDTH = 256
) (
    input  wire [        WIDTH-1:0] bits,
    output wire [        WIDTH-1:0] one_hot,
    output reg  [$clog2(WIDTH)-1:0] index
);

  localparam INDEX_W = $clog2(WIDTH);

  // The bits below each position are found by a prefix OR in log steps,
  // because the two's complement form becomes a carry chain as long as the
  // vector in synthesis.
  reg     [WIDTH-1:0] below;
  integer             step;

  always @(*) begin
    below = bits << 1;
    for (step = 1; step < WIDTH; step = step * 2) begin
      below = below | (below << step);
    end
  end

  assign one_hot = bits & ~below;

  always @(*) begin
    index = {INDEX_W{1'b0}};
    for (step = 0; step < WIDTH; step = step + 1) begin
      if (one_hot[step]) begin
        index = index | step[INDEX_W-1:0];
      end
    end
  end

endmodule
