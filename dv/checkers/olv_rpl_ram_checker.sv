// Access rules of the Olivares-RPL RAM wrappers

module olv_rpl_ram_checker #(
    parameter DEPTH    = 128,
    parameter ONE_PORT = 1
) (
    input logic                     clk,
    input logic                     wr_en,
    input logic [$clog2(DEPTH)-1:0] wr_addr,
    input logic                     rd_en,
    input logic [$clog2(DEPTH)-1:0] rd_addr
);

  localparam ADDR_W = $clog2(DEPTH);
  localparam [ADDR_W:0] LIMIT = DEPTH;

  // The wrappers have no reset, so we judge from the second clock edge on,
  // when the enables come from flops that have seen at least one reset edge.
  // An edge at time zero from the clock's random start value is ignored, as
  // in the Olivares-LPM checkers.
  logic [1:0] edges;

  initial begin
    edges = 2'd0;
  end

  always @(posedge clk) begin
    if ($time > 0 && edges != 2'd2) begin
      edges <= edges + 2'd1;
    end
  end

  wire armed = edges == 2'd2;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!armed);

  // verilog_format: off

  enables_known :
  assert property (!$isunknown({wr_en, rd_en}));

  write_address_known :
  assert property (wr_en |-> !$isunknown(wr_addr));

  read_address_known :
  assert property (rd_en |-> !$isunknown(rd_addr));

  write_in_range :
  assert property (wr_en |-> {1'b0, wr_addr} < LIMIT);

  read_in_range :
  assert property (rd_en |-> {1'b0, rd_addr} < LIMIT);

  generate
    if (ONE_PORT != 0) begin : g_one_port
      one_access_per_cycle :
      assert property (!(wr_en && rd_en));

      read_after_write :
      cover property (wr_en ##1 rd_en && rd_addr == $past(wr_addr));
    end else begin : g_two_port
      no_read_of_written_address :
      assert property (!(wr_en && rd_en && wr_addr == rd_addr));

      read_and_write :
      cover property (wr_en && rd_en);

      read_after_write :
      cover property (wr_en ##1 rd_en && rd_addr == $past(wr_addr));
    end
  endgenerate

  // verilog_format: on

endmodule

bind olv_rpl_ram_1p olv_rpl_ram_checker #(
    .DEPTH   (DEPTH),
    .ONE_PORT(1)
) u_olv_rpl_ram_checker (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .rd_en  (rd_en),
    .rd_addr(rd_addr)
);

bind olv_rpl_ram_1r1w olv_rpl_ram_checker #(
    .DEPTH   (DEPTH),
    .ONE_PORT(0)
) u_olv_rpl_ram_checker (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .rd_en  (rd_en),
    .rd_addr(rd_addr)
);
