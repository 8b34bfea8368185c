// One-port RAM wrapper, behavioural model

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

  reg  [ WIDTH-1:0] memory      [0:DEPTH-1];
  reg  [ WIDTH-1:0] rd_data_reg;
  wire [ADDR_W-1:0] addr;

  // The macro has one address port, so the model has one too. A write wins
  // if both enables are high, which the checker flags.
  assign addr = wr_en ? wr_addr : rd_addr;

  always @(posedge clk) begin
    if (wr_en) begin
      memory[addr] <= wr_data;
    end else if (rd_en) begin
      rd_data_reg <= memory[addr];
    end
  end

  assign rd_data = rd_data_reg;

endmodule
