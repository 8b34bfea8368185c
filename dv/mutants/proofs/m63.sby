[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -formal -I. olv_rpl_defs.vh olv_rpl_link.v mutant.v miter.v
prep -top miter
async2sync

[files]
../../../rtl/olv_rpl_defs.vh
../../../rtl/olv_rpl_link.v
../../../build/mut/proofs/m63/mutant.v
../../../build/mut/proofs/m63/miter.v
