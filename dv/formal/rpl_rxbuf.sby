[tasks]
order
progress
bound
cover

[options]
order: mode prove
order: depth 10
progress: mode prove
bound: mode prove
cover: mode cover
cover: depth 30

[engines]
order: smtbmc yices
progress: abc pdr
bound: abc pdr
cover: smtbmc yices

[script]
order: read_slang --single-unit -I. rpl_narrow.vh olv_rpl_ram_1r1w.v olv_rpl_rxbuf.v rpl_rxbuf.sv --top rpl_rxbuf
progress: read_slang --single-unit -I. -DCHECK_PROGRESS -DREGION_CAP=8 rpl_narrow.vh olv_rpl_ram_1r1w.v olv_rpl_rxbuf.v rpl_rxbuf.sv --top rpl_rxbuf
bound: read_slang --single-unit -I. -DCHECK_PROGRESS -DREGION_CAP=4 -DBOUND=23 rpl_narrow.vh olv_rpl_ram_1r1w.v olv_rpl_rxbuf.v rpl_rxbuf.sv --top rpl_rxbuf
cover: read_slang --single-unit -I. rpl_narrow.vh olv_rpl_ram_1r1w.v olv_rpl_rxbuf.v rpl_rxbuf.sv --top rpl_rxbuf
prep -top rpl_rxbuf

[files]
../../rtl/olv_rpl_defs.vh
../../rtl/olv_rpl_ram_1r1w.v
../../rtl/olv_rpl_rxbuf.v
rpl_narrow.vh
rpl_rxbuf.sv
