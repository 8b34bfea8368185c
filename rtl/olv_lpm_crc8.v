// Control block CRC-8

`include "olv_lpm_defs.vh"

module olv_lpm_crc8 (
    input  wire [`OLV_MSG_W-1:0] msg,
    output reg  [           7:0] crc
);

  integer bit_index;
  reg     feedback;

  // message bit 31 first
  always @(*) begin
    crc = `OLV_CRC_INIT;
    for (bit_index = `OLV_MSG_W - 1; bit_index >= 0; bit_index = bit_index - 1) begin
      feedback = crc[7] ^ msg[bit_index];
      crc = {crc[6:0], 1'b0} ^ ({8{feedback}} & `OLV_CRC_POLY);
    end
  end

endmodule
