// Clock gate, behavioural model

module olv_mtl_clock_gate (
    input  wire clk,
    input  wire enable,
    output wire gated_clk
);

  reg enable_latch;

  // Transparent while the clock is low. The latch is the intended
  // behaviour of the gate, so the lint rule against latches is waived here.
  /* verilator lint_off LATCH */
  always @(*) begin
    if (!clk) begin
      enable_latch = enable;
    end
  end

  /* verilator lint_on LATCH */

  assign gated_clk = clk & enable_latch;

endmodule
