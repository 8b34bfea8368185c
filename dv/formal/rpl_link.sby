[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 20

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang --single-unit -I. olv_rpl_defs.vh olv_rpl_link.v rpl_link.sv --top rpl_link
prep -top rpl_link

[files]
../../rtl/olv_rpl_defs.vh
../../rtl/olv_rpl_link.v
rpl_link.sv
