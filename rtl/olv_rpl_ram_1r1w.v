// One-read one-write RAM wrapper, behavioural model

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

  reg [WIDTH-1:0] memory      [0:DEPTH-1];
  reg [WIDTH-1:0] rd_data_reg;

  always @(posedge clk) begin
    if (wr_en) begin
      memory[wr_addr] <= wr_data;
    end
  end

  always @(posedge clk) begin
    if (rd_en) begin
      rd_data_reg <= memory[rd_addr];
    end
  end

  assign rd_data = rd_data_reg;

endmodule
