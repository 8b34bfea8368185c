# Olivares-MTL timing constraints, one 320 MHz clock (times in ps)

set clock_period 3125
create_clock -name clk -period $clock_period [get_ports clk]

# Every port is budgeted a fifth of the period outside the block, as in the
# other two blocks. A unit synthesized alone takes the same file, so the
# ports are taken from the top.
set port_max [expr {$clock_period * 0.2}]
set input_min 50
set output_min -20

set inputs [all_inputs -no_clocks]
set outputs [all_outputs]

set_input_delay -clock clk -max $port_max $inputs
set_input_delay -clock clk -min $input_min $inputs
set_output_delay -clock clk -max $port_max $outputs
set_output_delay -clock clk -min $output_min $outputs

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2.0 $outputs

# Olivares-RPL boundary budgets, as times after the clock edge at which a
# signal is valid at the boundary. The readies to the PHY run through all
# three blocks in one cycle: the LPM's s_tx_ready gives the replay layer's
# s_tx_ready, which also follows s_tx_vc, and s_tx_valid follows that. So
# these ports get more than the fifth. m_rx_ready goes on to the receive
# RAM's read address in the replay layer, which needs most of the period, so
# we keep it to a few gates after the consumers' readies. The other ports of
# the boundary keep the fifth.
set rpl_ready_valid_by 1350
set tx_vc_valid_by 800
set tx_valid_by 1425
set rx_ready_valid_by 1250

set rpl_ready [get_ports -quiet s_tx_ready]
set tx_vc [get_ports -quiet s_tx_vc*]
set tx_payload [get_ports -quiet {s_tx_valid s_tx_data*}]
set rx_ready [get_ports -quiet m_rx_ready*]

if {[llength $rpl_ready] > 0} {
  set_input_delay -clock clk -max $rpl_ready_valid_by $rpl_ready
}
if {[llength $tx_vc] > 0} {
  set_output_delay -clock clk -max [expr {$clock_period - $tx_vc_valid_by}] $tx_vc
}
if {[llength $tx_payload] > 0} {
  set_output_delay -clock clk -max [expr {$clock_period - $tx_valid_by}] $tx_payload
}
if {[llength $rx_ready] > 0} {
  set_output_delay -clock clk -max [expr {$clock_period - $rx_ready_valid_by}] $rx_ready
}
