# Olivares-RPL timing constraints, one 320 MHz clock (times in ps)

set clock_period 3125
create_clock -name clk -period $clock_period [get_ports clk]

# Every port is budgeted a fifth of the period outside the block on its slow
# path, as in Olivares-LPM, except those at the Olivares-MTL boundary below,
# which take the split of that boundary. The same file serves the transmit and receive
# paths when they are synthesized alone, so the ports are taken from the top
# rather than listed. There the inner ports get the same fifth, which stands
# for the register and the wire on the other unit's side.
set port_max [expr {$clock_period * 0.2}]
set input_min 50
set output_min -20

set inputs [all_inputs -no_clocks]
set outputs [all_outputs]

set_input_delay -clock clk -max $port_max $inputs
set_input_delay -clock clk -min $input_min $inputs
set_output_delay -clock clk -max $port_max $outputs
set_output_delay -clock clk -min $output_min $outputs

# Olivares-MTL boundary, as times after the clock edge at which a signal is
# valid at the boundary (both interface specifications, section
# Integration). The transaction layer's s_tx_valid follows our s_tx_ready,
# and its m_rx_ready is combinational from its consumers' readies, so these
# arrive later than the fifth. s_tx_ready follows m_flit_ready and s_tx_vc
# in the same cycle and is due by 1,350 ps. Our other outputs to the layer
# leave registers and are due by 625 ps, which the layer's own constraints
# take as their input delay. A port that the top being synthesized lacks is
# skipped.
set tx_vc_valid_by 800
set tx_valid_by 1425
set rx_ready_valid_by 1250
set tx_ready_valid_by 1350
set tl_output_valid_by 625

set tx_vc [get_ports -quiet s_tx_vc*]
set tx_payload [get_ports -quiet {s_tx_valid s_tx_data*}]
set rx_ready [get_ports -quiet m_rx_ready*]
set tx_ready [get_ports -quiet s_tx_ready]
set tl_outputs [get_ports -quiet {tx_credit* tx_credit_two* m_rx_valid m_rx_vc* m_rx_data* tl_up tl_flushed}]

if {[llength $tx_vc] > 0} {
  set_input_delay -clock clk -max $tx_vc_valid_by $tx_vc
}
if {[llength $tx_payload] > 0} {
  set_input_delay -clock clk -max $tx_valid_by $tx_payload
}
if {[llength $rx_ready] > 0} {
  set_input_delay -clock clk -max $rx_ready_valid_by $rx_ready
}
if {[llength $tx_ready] > 0} {
  set_output_delay -clock clk -max [expr {$clock_period - $tx_ready_valid_by}] $tx_ready
}
if {[llength $tl_outputs] > 0} {
  set_output_delay -clock clk -max [expr {$clock_period - $tl_output_valid_by}] $tl_outputs
}

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2.0 $outputs

# No timing exceptions: every path of the block is a single-cycle path of clk.
