// Olivares-LPM error and residency counters

`include "olv_lpm_defs.vh"

// Four 16-bit error counters that saturate, and six 32-bit residency counters
// that wrap. At most one residency class holds in a cycle, so the six
// residency counters share one incrementer through a one-hot select. A clear
// that meets an increment leaves the counter at one.

module olv_lpm_counters #(
    parameter HAS_RESIDENCY = 1
) (
    input wire clk,
    input wire rst_n,

    // link state
    input wire [2:0] link_state,
    input wire [1:0] tx_width,
    input wire [1:0] tx_l0s_state,

    // events and clears
    input wire [3:0] error_event,
    input wire [3:0] error_clear,
    input wire [5:0] residency_clear,

    // counts
    output wire [4*16-1:0] error_count,
    output wire [6*32-1:0] residency_count
);

  localparam CNT_W = 16;
  localparam NUM_CNT = 4;
  localparam RES_W = 32;
  localparam NUM_RES = 6;

  // residency classes, in register order
  localparam RES_X8 = 0;
  localparam RES_X4 = 1;
  localparam RES_X2 = 2;
  localparam RES_L0S = 3;
  localparam RES_L1 = 4;
  localparam RES_TRAIN = 5;

  // error counters
  genvar index;

  generate
    for (index = 0; index < NUM_CNT; index = index + 1) begin : g_error
      reg  [CNT_W-1:0] count_reg;
      wire             saturated;

      assign saturated = &count_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          count_reg <= {CNT_W{1'b0}};
        end else if (error_clear[index]) begin
          count_reg <= {{(CNT_W - 1) {1'b0}}, error_event[index]};
        end else if (error_event[index] && !saturated) begin
          count_reg <= count_reg + 1'b1;
        end
      end

      assign error_count[index*CNT_W+:CNT_W] = count_reg;
    end
  endgenerate

  // residency counters
  generate
    if (HAS_RESIDENCY != 0) begin : g_residency
      wire                  in_l0;
      wire                  tx_in_l0s;
      wire    [NUM_RES-1:0] residency_class;
      reg     [  RES_W-1:0] selected;
      wire    [  RES_W-1:0] incremented;
      integer               select_index;

      assign in_l0 = (link_state == `OLV_LINK_L0);
      assign tx_in_l0s = (tx_l0s_state == `OLV_TXS_L0S);

      // class of this cycle, one-hot or zero
      assign residency_class[RES_X8] = in_l0 & ~tx_in_l0s & (tx_width == `OLV_WIDTH_X8);
      assign residency_class[RES_X4] = in_l0 & ~tx_in_l0s & (tx_width == `OLV_WIDTH_X4);
      assign residency_class[RES_X2] = in_l0 & ~tx_in_l0s & (tx_width == `OLV_WIDTH_X2);
      assign residency_class[RES_L0S] = in_l0 & tx_in_l0s;
      assign residency_class[RES_L1] = (link_state == `OLV_LINK_L1);
      assign residency_class[RES_TRAIN] = (link_state == `OLV_LINK_TRAINING);

      // shared incrementer
      always @(*) begin
        selected = {RES_W{1'b0}};
        for (select_index = 0; select_index < NUM_RES; select_index = select_index + 1) begin
          selected = selected | ({RES_W{residency_class[select_index]}} &
                                 residency_count[select_index*RES_W+:RES_W]);
        end
      end

      assign incremented = selected + 1'b1;

      for (index = 0; index < NUM_RES; index = index + 1) begin : g_count
        reg [RES_W-1:0] count_reg;

        always @(posedge clk) begin
          if (!rst_n) begin
            count_reg <= {RES_W{1'b0}};
          end else if (residency_clear[index]) begin
            count_reg <= {{(RES_W - 1) {1'b0}}, residency_class[index]};
          end else if (residency_class[index]) begin
            count_reg <= incremented;
          end
        end

        assign residency_count[index*RES_W+:RES_W] = count_reg;
      end
    end else begin : g_no_residency
      assign residency_count = {(NUM_RES * RES_W) {1'b0}};
    end
  endgenerate

endmodule
