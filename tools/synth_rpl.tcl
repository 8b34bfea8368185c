# gatesyn script: synthesis of Olivares-RPL or one of its paths for ASAP7
#
# gatesyn tools/synth_rpl.tcl FILE_LIST SDC OUT_DIR THREADS TOP LIB..
# TOP is olv_rpl, olv_rpl_tx (the transmit path) or olv_rpl_rx_path (the
# receive path, wired in syn/olv_rpl_rx_path.v). The RAM macros' Liberty
# files come last among the LIBs, because the first file sets the time unit.
# With SYNTH_STAGES set to a folder, the inner stages are written there for
# the equivalence check.

lassign $argv file_list sdc out_dir threads top
set libs [lrange $argv 5 end]
set started [clock milliseconds]

# units kept as modules, by top
set units_of_top {
  olv_rpl {
    olv_rpl_regs olv_rpl_link olv_rpl_tx olv_rpl_replay olv_rpl_rx
    olv_rpl_seq olv_rpl_rxbuf olv_rpl_crc olv_rpl_ram_1p olv_rpl_ram_1r1w
  }
  olv_rpl_tx {olv_rpl_crc}
  olv_rpl_rx_path {olv_rpl_rx olv_rpl_seq olv_rpl_rxbuf olv_rpl_crc olv_rpl_ram_1r1w}
}
if {![dict exists $units_of_top $top]} {
  error "no synthesis set up for top $top"
}

# ASAP7 views in place of the behavioural models
set mapped {
  olv_rpl_clock_gate.v syn/olv_rpl_clock_gate_asap7.v
  olv_rpl_ram_1p.v     syn/olv_rpl_ram_1p_asap7.v
  olv_rpl_ram_1r1w.v   syn/olv_rpl_ram_1r1w_asap7.v
}

file mkdir $out_dir

# file list
set sources {}
set includes {}
set parameters {}
set handle [open $file_list]
foreach line [split [read $handle] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "//*" $line]} {
    continue
  } elseif {[string match "+incdir+*" $line]} {
    lappend includes [string range $line 8 end]
  } elseif {[string match "-G*" $line]} {
    lappend parameters [string range $line 2 end]
  } elseif {[dict exists $mapped [file tail $line]]} {
    lappend sources [dict get $mapped [file tail $line]]
  } else {
    lappend sources $line
  }
}
close $handle
if {$top eq "olv_rpl_rx_path"} {
  lappend sources syn/olv_rpl_rx_path.v
}

set_thread_count $threads

# Cells kept out as for Olivares-LPM: the smallest drive strengths, scan
# flops and clock gates other than the one the wrapper instantiates.
foreach lib $libs {
  read_liberty $lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

set read_options {}
foreach dir $includes {
  lappend read_options -include $dir
}
foreach parameter $parameters {
  lappend read_options -parameter $parameter
}
read_rtl -top $top {*}$read_options {*}$sources

# Buffer trees on nets to four or more data pins of registers and macros.
# Without them a macro pin (5 fF) hangs on an unsized driver until layout,
# and the slack reported here would be that of an unbuffered netlist.
#
# The aim is gatesyn's default, the full period. Other nets with many readers,
# such as the layer's flush, are still left to layout unbuffered, so
# report_checks can come out below gatesyn's own layout estimate.
set_layout_estimate -figures {pin_trees 4}

set_keep_hierarchy {*}[dict get $units_of_top $top]
set_reset_inputs rst_n
set_design_rules -same_polarity -keep_macros

link_design $top
read_sdc $sdc

if {[info exists ::env(SYNTH_STAGES)] && $::env(SYNTH_STAGES) ne ""} {
  synthesize -stages $::env(SYNTH_STAGES)
} else {
  synthesize
}

write_netlist $out_dir/${top}_synth.v

# Reports print to the log unless redirected, and the summary reads the files.
report_memories > $out_dir/memories.rpt
report_cell_usage > $out_dir/cells.rpt
report_checks -path_count 20 -digits 1 > $out_dir/timing.rpt
report_checks -path_count 200 -format end -digits 1 > $out_dir/endpoints.rpt

puts "worst setup slack: [worst_slack -max] ps"
puts "synthesis time: [expr {([clock milliseconds] - $started) / 1000}] s"
