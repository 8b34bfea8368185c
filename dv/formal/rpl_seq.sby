[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 10
cover: mode cover
cover: depth 16

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang --single-unit -I. olv_rpl_defs.vh olv_rpl_write_decode.v olv_rpl_seq.v rpl_seq.sv --top rpl_seq
prep -top rpl_seq

[files]
../../rtl/olv_rpl_defs.vh
../../rtl/olv_rpl_seq.v
../../rtl/olv_rpl_write_decode.v
rpl_seq.sv
