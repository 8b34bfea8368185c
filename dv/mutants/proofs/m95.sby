[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -formal -I. olv_rpl_defs.vh rpl_narrow.vh olv_rpl_write_decode.v olv_rpl_ram_1r1w.v olv_rpl_rxbuf.v mutant.v miter.v
prep -top miter
async2sync

[files]
../../../rtl/olv_rpl_defs.vh
../../formal/rpl_narrow.vh
../../../rtl/olv_rpl_write_decode.v
../../../rtl/olv_rpl_ram_1r1w.v
../../../rtl/olv_rpl_rxbuf.v
../../../build/mut/proofs/m95/mutant.v
../../../build/mut/proofs/m95/miter.v
