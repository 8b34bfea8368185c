[tasks]
order_vc1
order_vc2
order_vc3
order_vc4
bound_vc1
bound_vc2
bound_vc3
bound_vc4
cover_vc1
cover_vc2
cover_vc3
cover_vc4

[options]
order_vc1: mode prove
order_vc1: depth 4
order_vc2: mode prove
order_vc2: depth 4
order_vc3: mode prove
order_vc3: depth 4
order_vc4: mode prove
order_vc4: depth 4
bound_vc1: mode prove
bound_vc1: depth 4
bound_vc2: mode prove
bound_vc2: depth 4
bound_vc3: mode prove
bound_vc3: depth 4
bound_vc4: mode prove
bound_vc4: depth 4
cover_vc1: mode cover
cover_vc1: depth 30
cover_vc2: mode cover
cover_vc2: depth 30
cover_vc3: mode cover
cover_vc3: depth 30
cover_vc4: mode cover
cover_vc4: depth 30

[engines]
order_vc1: smtbmc yices
order_vc2: smtbmc yices
order_vc3: smtbmc yices
order_vc4: smtbmc yices
bound_vc1: smtbmc yices
bound_vc2: smtbmc yices
bound_vc3: smtbmc yices
bound_vc4: smtbmc yices
cover_vc1: smtbmc yices
cover_vc2: smtbmc yices
cover_vc3: smtbmc yices
cover_vc4: smtbmc yices

[script]
order_vc1: read_slang --single-unit -I. -G NUM_VC=1 rpl_narrow.vh olv_rpl_write_decode.v olv_rpl_ram_1r1w.v olv_rpl_rxbuf.v rpl_rxbuf.sv --top rpl_rxbuf
order_vc2: read_slang --single-unit -I. -G NUM_VC=2 rpl_narrow.vh olv_rpl_write_decode.v olv_rpl_ram_1r1w.v olv_rpl_rxbuf.v rpl_rxbuf.sv --top rpl_rxbuf
order_vc3: read_slang --single-unit -I. -G NUM_VC=3 rpl_narrow.vh olv_rpl_write_decode.v olv_rpl_ram_1r1w.v olv_rpl_rxbuf.v rpl_rxbuf.sv --top rpl_rxbuf
order_vc4: read_slang --single-unit -I. -G NUM_VC=4 rpl_narrow.vh olv_rpl_write_decode.v olv_rpl_ram_1r1w.v olv_rpl_rxbuf.v rpl_rxbuf.sv --top rpl_rxbuf
bound_vc1: read_slang --single-unit -I. -G NUM_VC=1 -DCHECK_PROGRESS rpl_narrow.vh olv_rpl_write_decode.v olv_rpl_ram_1r1w.v olv_rpl_rxbuf.v rpl_rxbuf.sv --top rpl_rxbuf
bound_vc2: read_slang --single-unit -I. -G NUM_VC=2 -DCHECK_PROGRESS rpl_narrow.vh olv_rpl_write_decode.v olv_rpl_ram_1r1w.v olv_rpl_rxbuf.v rpl_rxbuf.sv --top rpl_rxbuf
bound_vc3: read_slang --single-unit -I. -G NUM_VC=3 -DCHECK_PROGRESS rpl_narrow.vh olv_rpl_write_decode.v olv_rpl_ram_1r1w.v olv_rpl_rxbuf.v rpl_rxbuf.sv --top rpl_rxbuf
bound_vc4: read_slang --single-unit -I. -G NUM_VC=4 -DCHECK_PROGRESS rpl_narrow.vh olv_rpl_write_decode.v olv_rpl_ram_1r1w.v olv_rpl_rxbuf.v rpl_rxbuf.sv --top rpl_rxbuf
cover_vc1: read_slang --single-unit -I. -G NUM_VC=1 rpl_narrow.vh olv_rpl_write_decode.v olv_rpl_ram_1r1w.v olv_rpl_rxbuf.v rpl_rxbuf.sv --top rpl_rxbuf
cover_vc2: read_slang --single-unit -I. -G NUM_VC=2 rpl_narrow.vh olv_rpl_write_decode.v olv_rpl_ram_1r1w.v olv_rpl_rxbuf.v rpl_rxbuf.sv --top rpl_rxbuf
cover_vc3: read_slang --single-unit -I. -G NUM_VC=3 rpl_narrow.vh olv_rpl_write_decode.v olv_rpl_ram_1r1w.v olv_rpl_rxbuf.v rpl_rxbuf.sv --top rpl_rxbuf
cover_vc4: read_slang --single-unit -I. -G NUM_VC=4 rpl_narrow.vh olv_rpl_write_decode.v olv_rpl_ram_1r1w.v olv_rpl_rxbuf.v rpl_rxbuf.sv --top rpl_rxbuf
prep -top rpl_rxbuf

[files]
../../rtl/olv_rpl_defs.vh
../../rtl/olv_rpl_write_decode.v
../../rtl/olv_rpl_ram_1r1w.v
../../rtl/olv_rpl_rxbuf.v
rpl_narrow.vh
rpl_rxbuf.sv
