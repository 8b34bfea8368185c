[tasks]
order
progress
progress_vc4
bound
cover

[options]
order: mode prove
order: depth 10
progress: mode prove
progress_vc4: mode prove
bound: mode prove
cover: mode cover
cover: depth 30

[engines]
order: smtbmc yices
progress: abc pdr
progress_vc4: abc pdr
bound: abc pdr
cover: smtbmc yices

[script]
order: read_slang --single-unit -I. rpl_narrow.vh olv_rpl_ram_1r1w.v olv_rpl_rxbuf.v rpl_rxbuf.sv --top rpl_rxbuf
progress: read_slang --single-unit -I. -DCHECK_PROGRESS -G RX_DEPTH=8 rpl_narrow.vh olv_rpl_ram_1r1w.v olv_rpl_rxbuf.v rpl_rxbuf.sv --top rpl_rxbuf
progress_vc4: read_slang --single-unit -I. -DCHECK_PROGRESS -G NUM_VC=4 -G RX_DEPTH=4 rpl_narrow.vh olv_rpl_ram_1r1w.v olv_rpl_rxbuf.v rpl_rxbuf.sv --top rpl_rxbuf
bound: read_slang --single-unit -I. -DCHECK_PROGRESS -DBOUND=23 -G RX_DEPTH=4 rpl_narrow.vh olv_rpl_ram_1r1w.v olv_rpl_rxbuf.v rpl_rxbuf.sv --top rpl_rxbuf
cover: read_slang --single-unit -I. rpl_narrow.vh olv_rpl_ram_1r1w.v olv_rpl_rxbuf.v rpl_rxbuf.sv --top rpl_rxbuf
prep -top rpl_rxbuf

[files]
../../rtl/olv_rpl_defs.vh
../../rtl/olv_rpl_ram_1r1w.v
../../rtl/olv_rpl_rxbuf.v
rpl_narrow.vh
rpl_rxbuf.sv
