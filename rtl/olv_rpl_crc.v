// Olivares-RPL flit CRC

`include "olv_rpl_defs.vh"

// CRC-32C (reflected, init and final XOR all ones) of the checked bits of a
// flit in one cycle. The CRC is linear in the data, so we build each output
// bit as the XOR of the data bits under a constant mask plus a constant for
// the init and final values. Both constants come from constant functions that
// run the bit-serial CRC at elaboration.

module olv_rpl_crc (
    input  wire [`OLV_RPL_CHECKED_W-1:0] data,
    output wire [    `OLV_RPL_CRC_W-1:0] crc
);

  localparam DATA_W = `OLV_RPL_CHECKED_W;
  localparam CRC_W = `OLV_RPL_CRC_W;
  localparam CRC_BIT_W = $clog2(CRC_W);
  localparam [CRC_W-1:0] POLY = 32'h82F6_3B78;
  localparam [CRC_W-1:0] ALL_ONES = {CRC_W{1'b1}};

  // one bit-serial step with a zero data bit
  function [CRC_W-1:0] crc_shift;
    input [CRC_W-1:0] state;
    begin
      crc_shift = (state >> 1) ^ (state[0] ? POLY : {CRC_W{1'b0}});
    end
  endfunction

  // Data bit i enters the serial CRC as the (i+1)th bit, so its effect on the
  // result is the CRC of a lone 1 followed by DATA_W-1-i zero bits. We walk
  // from the last data bit back to the first and shift once per bit, which
  // costs DATA_W steps per output bit rather than DATA_W squared.
  function [DATA_W-1:0] crc_mask;
    input [CRC_BIT_W-1:0] crc_bit;
    reg     [CRC_W-1:0] effect;
    integer             data_bit;
    begin
      crc_mask = {DATA_W{1'b0}};
      effect   = POLY;
      for (data_bit = DATA_W - 1; data_bit >= 0; data_bit = data_bit - 1) begin
        crc_mask[data_bit] = effect[crc_bit];
        effect = crc_shift(effect);
      end
    end
  endfunction

  // CRC of zero bits, which carries the init and final values
  function [CRC_W-1:0] crc_zero;
    input integer length;
    reg     [CRC_W-1:0] state;
    integer             data_bit;
    begin
      state = ALL_ONES;
      for (data_bit = 0; data_bit < length; data_bit = data_bit + 1) begin
        state = crc_shift(state);
      end
      crc_zero = state ^ ALL_ONES;
    end
  endfunction

  localparam [CRC_W-1:0] ZERO_CRC = crc_zero(DATA_W);

  genvar crc_bit;
  generate
    for (crc_bit = 0; crc_bit < CRC_W; crc_bit = crc_bit + 1) begin : g_bit
      localparam [DATA_W-1:0] MASK = crc_mask(crc_bit);

      assign crc[crc_bit] = ^(data & MASK) ^ ZERO_CRC[crc_bit];
    end
  endgenerate

endmodule
