[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -formal -I. olv_lpm_defs.vh olv_lpm_rx_decode.v olv_lpm_crc8.v mutant.v miter.v
prep -top miter
async2sync

[files]
../../../rtl/olv_lpm_defs.vh
../../../rtl/olv_lpm_rx_decode.v
../../../rtl/olv_lpm_crc8.v
../../../build/mut/proofs/m98/mutant.v
../../../build/mut/proofs/m98/miter.v
