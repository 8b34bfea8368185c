// Assumed beyond the Liberty: enables and mask bits active high, rdata_out unknown after an edge without ren_in or one that writes the word read

module olv_model_regfile #(
    parameter DEPTH = 128,
    parameter WIDTH = 64
) (
    input  wire                     rclk,
    input  wire                     wclk,
    input  wire                     ren_in,
    input  wire [$clog2(DEPTH)-1:0] raddr_in,
    output reg  [        WIDTH-1:0] rdata_out,
    input  wire                     wen_in,
    input  wire [$clog2(DEPTH)-1:0] waddr_in,
    input  wire [        WIDTH-1:0] wdata_in,
    input  wire [        WIDTH-1:0] wmask_in
);

  reg     [WIDTH-1:0] memory    [0:DEPTH-1];
  reg     [WIDTH-1:0] word_read;

  integer             word;

  // Write. Bits under an unknown mask, enable or address become unknown
  // wherever they could have changed.
  always @(posedge wclk) begin
    if (wen_in !== 1'b0) begin
      if ($isunknown(waddr_in)) begin
        for (word = 0; word < DEPTH; word = word + 1) begin
          memory[word] <= (memory[word] & ~wmask_in) | ({WIDTH{1'bx}} & wmask_in);
        end
      end else begin
        memory[waddr_in] <= wen_in ? (memory[waddr_in] & ~wmask_in) | (wdata_in & wmask_in) : memory[waddr_in];
      end
    end
  end

  // Read. The Liberty gives no order between the ports, so a read at an edge
  // that also writes the word returns the written bits unknown. Both clocks
  // high at the read edge is taken as one edge, as when they share a net.
  always @(posedge rclk) begin
    if (ren_in === 1'b1 && !$isunknown(raddr_in)) begin
      word_read = memory[raddr_in];
      if (wclk === 1'b1 && wen_in !== 1'b0 && (waddr_in === raddr_in || $isunknown(waddr_in))) begin
        word_read = (word_read & ~wmask_in) | ({WIDTH{1'bx}} & wmask_in);
      end
      rdata_out <= word_read;
    end else begin
      rdata_out <= {WIDTH{1'bx}};
    end
  end

endmodule
