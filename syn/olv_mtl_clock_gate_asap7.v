// Clock gate, ASAP7 integrated clock-gate cell for synthesis

module olv_mtl_clock_gate (
    input  wire clk,
    input  wire enable,
    output wire gated_clk
);

  // no scan, so the test enable is tied low
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk),
      .ENA (enable),
      .SE  (1'b0),
      .GCLK(gated_clk)
  );

endmodule
