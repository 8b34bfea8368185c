# gatesyn script: synthesis of a block with RAM macros, one of its units, or
# the stacked port
#
# gatesyn tools/synth_rpl.tcl FILE_LISTS SDC OUT_DIR THREADS TOP LIB..
# FILE_LISTS is one of rtl/*.f, or several in one word with spaces between.
# TOP is olv_rpl, olv_rpl_tx (the transmit path), olv_rpl_rx_path (the
# receive path), olv_mtl or one of its units, or olv_port (the three blocks
# joined by name). A top that is not in the file lists is a wrapper in syn/
# under its own name. The RAM macros' Liberty files come last among the LIBs,
# because the first file sets the time unit. With SYNTH_STAGES set to a
# folder, the inner stages are written there for the equivalence check.

lassign $argv file_lists sdc out_dir threads top
set libs [lrange $argv 5 end]
set started [clock milliseconds]

# units kept as modules, by top
set rpl_units {
  olv_rpl_regs olv_rpl_link olv_rpl_tx olv_rpl_replay olv_rpl_rx
  olv_rpl_seq olv_rpl_rxbuf olv_rpl_crc olv_rpl_ram_1p olv_rpl_ram_1r1w
}
set mtl_units {
  olv_mtl_regs olv_mtl_req olv_mtl_tx olv_mtl_rx olv_mtl_hazard olv_mtl_cpl
}
set lpm_units {
  olv_lpm_regs olv_lpm_activity olv_lpm_power olv_lpm_width olv_lpm_retrain
  olv_lpm_tx olv_lpm_rx
}
set units_of_top [dict create \
  olv_rpl $rpl_units \
  olv_rpl_tx {olv_rpl_crc} \
  olv_rpl_rx_path {olv_rpl_rx olv_rpl_seq olv_rpl_rxbuf olv_rpl_crc olv_rpl_ram_1r1w} \
  olv_mtl $mtl_units \
  olv_port [concat olv_mtl $mtl_units olv_rpl $rpl_units olv_lpm $lpm_units] \
]
foreach unit $mtl_units {
  dict set units_of_top $unit {}
}
if {![dict exists $units_of_top $top]} {
  error "no synthesis set up for top $top"
}

# ASAP7 views in place of the behavioural models
set mapped {
  olv_rpl_clock_gate.v syn/olv_rpl_clock_gate_asap7.v
  olv_rpl_ram_1p.v     syn/olv_rpl_ram_1p_asap7.v
  olv_rpl_ram_1r1w.v   syn/olv_rpl_ram_1r1w_asap7.v
  olv_mtl_clock_gate.v syn/olv_mtl_clock_gate_asap7.v
  olv_lpm_clock_gate.v syn/olv_lpm_clock_gate_asap7.v
}

file mkdir $out_dir

# file lists
set sources {}
set includes {}
set parameters {}
foreach file_list $file_lists {
  set handle [open $file_list]
  foreach line [split [read $handle] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "//*" $line]} {
      continue
    } elseif {[string match "+incdir+*" $line]} {
      set dir [string range $line 8 end]
      if {$dir ni $includes} {
        lappend includes $dir
      }
    } elseif {[string match "-G*" $line]} {
      lappend parameters [string range $line 2 end]
    } elseif {[dict exists $mapped [file tail $line]]} {
      lappend sources [dict get $mapped [file tail $line]]
    } else {
      lappend sources $line
    }
  }
  close $handle
}

# Build parameters of a file list belong to its block's top, so they can't
# be passed on to a wrapper that joins several blocks.
if {[llength $file_lists] > 1 && [llength $parameters] > 0} {
  error "build parameters in the file lists of a joined top: $parameters"
}
if {[file exists syn/$top.v]} {
  lappend sources syn/$top.v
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

set units [dict get $units_of_top $top]
if {[llength $units] > 0} {
  set_keep_hierarchy {*}$units
}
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
# every endpoint, for the worst slack of each unit
report_checks -path_count 1000000 -format end -digits 1 > $out_dir/endpoints.rpt
set handle [open $out_dir/units.txt w]
puts $handle [join $units "\n"]
close $handle

# Paths between the blocks of the stacked port: through the port nets of
# the driving block (ports of kept modules are nets here, not pins) to the
# pins of the reading block, since a port net is also read inside its own
# block. A pattern with * takes in every level below. The flit data has no
# flop in Olivares-LPM before the PHY, so its paths end at the port's outputs.
if {$top eq "olv_port"} {
  set crossings {
    mtl_rx_ready     {u_mtl/m_rx_ready[*]} {u_rpl/*/*}
    mtl_rx_ready_ram {u_mtl/m_rx_ready[*]} {u_rpl/u_rxbuf/*/raddr_in*}
    mtl_tx_vc        {u_mtl/s_tx_vc[*]} {u_rpl/*/*}
    mtl_tx_valid     {u_mtl/s_tx_valid} {u_rpl/*/*}
    mtl_tx_data      {u_mtl/s_tx_data[*]} {u_rpl/*/*}
    rpl_tx_ready     {u_rpl/s_tx_ready} {u_mtl/*/*}
    rpl_credit       {u_rpl/tx_credit[*] u_rpl/tx_credit_two[*]} {u_mtl/*/*}
    rpl_rx_valid     {u_rpl/m_rx_valid u_rpl/m_rx_vc[*]} {u_mtl/*/*}
    rpl_rx_data      {u_rpl/m_rx_data[*]} {u_mtl/*/*}
    rpl_tl           {u_rpl/tl_up u_rpl/tl_flushed} {u_mtl/*/*}
    rpl_flit_valid   {u_rpl/m_flit_valid} {u_lpm/*/*}
    rpl_flit_data    {u_rpl/m_flit_data[*]} {u_lpm/*/* phy_tx_data[*]}
    rpl_flit_ready   {u_rpl/s_flit_ready} {u_lpm/*/*}
    rpl_retrain      {u_rpl/ll_retrain_req} {u_lpm/*/*}
    rpl_quiesce_ack  {u_rpl/ll_quiesce_ack} {u_lpm/*/*}
    lpm_tx_ready     {u_lpm/s_tx_ready} {u_rpl/*/*}
    lpm_rx_valid     {u_lpm/m_rx_valid} {u_rpl/*/*}
    lpm_rx_data      {u_lpm/m_rx_data[*]} {u_rpl/*/*}
    lpm_ll           {u_lpm/ll_quiesce_req u_lpm/ll_link_up u_lpm/ll_rx_drop} {u_rpl/*/*}
  }

  # Paths are reported by where they start: at a flop or RAM macro of the
  # driving block, at one of another block (s_tx_vc comes back as s_tx_ready
  # through the replay layer), and at the port's inputs, such as rst_n,
  # whose time at the boundary rests on the input delay of the constraints.
  # The report takes each kind apart, so that paths from another block never
  # hide the driving block's own among the worst endpoints.
  set launch_of [dict create]
  foreach pin [concat [all_registers -clock_pins] [get_pins {*/clk */rclk}]] {
    dict lappend launch_of [lindex [split [get_full_name $pin] /] 0] $pin
  }
  set launch_inputs [all_inputs -no_clocks]
  file mkdir $out_dir/crossings
  set handle [open $out_dir/crossings/classes.txt w]
  foreach {name nets ends} $crossings {
    puts $handle [list $name $nets $ends]
  }
  close $handle
  set readers [dict create]
  foreach {name nets ends} $crossings {
    if {![dict exists $readers $ends]} {
      set pins {}
      foreach pattern $ends {
        if {[string first / $pattern] >= 0} {
          lappend pins {*}[get_pins $pattern]
        } else {
          lappend pins {*}[get_ports $pattern]
        }
      }
      dict set readers $ends $pins
    }
    set through [get_nets $nets]
    set driver [lindex [split [lindex $nets 0] /] 0]
    set launch_other {}
    dict for {block pins} $launch_of {
      if {$block ne $driver} {
        lappend launch_other {*}$pins
      }
    }
    report_checks -from [dict get $launch_of $driver] -through $through -to [dict get $readers $ends] \
      -path_count 200 -digits 1 > $out_dir/crossings/${name}_flops.rpt
    report_checks -from $launch_other -through $through -to [dict get $readers $ends] -path_count 200 -digits 1 \
      > $out_dir/crossings/${name}_through.rpt
    report_checks -from $launch_inputs -through $through -to [dict get $readers $ends] -path_count 200 -digits 1 \
      > $out_dir/crossings/${name}_inputs.rpt
  }
}

puts "worst setup slack: [worst_slack -max] ps"
puts "synthesis time: [expr {([clock milliseconds] - $started) / 1000}] s"
