[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang --single-unit -I. rpl_narrow.vh olv_rpl_ram_1p.v olv_rpl_replay.v rpl_replay.sv --top rpl_replay
prep -top rpl_replay

[files]
../../rtl/olv_rpl_defs.vh
../../rtl/olv_rpl_ram_1p.v
../../rtl/olv_rpl_replay.v
rpl_narrow.vh
rpl_replay.sv
