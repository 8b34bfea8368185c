[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -formal -I. olv_lpm_defs.vh olv_lpm_rx_deskew.v mutant.v miter.v
prep -top miter
async2sync

[files]
../../../rtl/olv_lpm_defs.vh
../../../rtl/olv_lpm_rx_deskew.v
../../../build/mut/proofs/m30/mutant.v
../../../build/mut/proofs/m30/miter.v
