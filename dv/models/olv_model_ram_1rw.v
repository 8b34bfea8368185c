// Assumed beyond the Liberty: enables active high, rd_out unknown after a write or an edge without ce_in

module olv_model_ram_1rw #(
    parameter DEPTH = 256,
    parameter WIDTH = 256
) (
    input  wire                     clk,
    input  wire                     ce_in,
    input  wire                     we_in,
    input  wire [$clog2(DEPTH)-1:0] addr_in,
    input  wire [        WIDTH-1:0] wd_in,
    output reg  [        WIDTH-1:0] rd_out
);

  reg     [WIDTH-1:0] memory[0:DEPTH-1];

  integer             word;

  // read
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b0 && !$isunknown(addr_in)) begin
      rd_out <= memory[addr_in];
    end else begin
      rd_out <= {WIDTH{1'bx}};
    end
  end

  // Write. An unknown enable leaves the addressed word unknown where the data
  // differs from it, and an unknown address spoils every word.
  always @(posedge clk) begin
    if (ce_in !== 1'b0 && we_in !== 1'b0) begin
      if ($isunknown(addr_in)) begin
        for (word = 0; word < DEPTH; word = word + 1) begin
          memory[word] <= {WIDTH{1'bx}};
        end
      end else begin
        memory[addr_in] <= (ce_in & we_in) ? wd_in : memory[addr_in];
      end
    end
  end

endmodule
