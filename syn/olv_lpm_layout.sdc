# Olivares-LPM layout constraints, one 320 MHz clock (times in ps)

set clock_period 3125
create_clock -name clk -period $clock_period [get_ports clk]

# port groups
set reset [get_ports rst_n]

set link_inputs [get_ports {s_tx_valid s_tx_data* m_rx_ready ll_retrain_req}]
set quiesce_ack [get_ports ll_quiesce_ack]
set phy_inputs [get_ports {phy_tx_pstate[*] phy_rx_data* phy_rx_ctrl* phy_rx_lock* phy_rx_eidle* phy_rx_pstate[*]}]
set apb_inputs [get_ports {s_apb_psel s_apb_penable s_apb_pwrite s_apb_paddr* s_apb_pwdata*}]

set flit_outputs [get_ports {m_rx_data*}]
set ready_output [get_ports s_tx_ready]
set link_outputs [get_ports {m_rx_valid ll_quiesce_req ll_link_up ll_rx_drop}]
set irq [get_ports irq]
set phy_outputs [get_ports {phy_tx_data* phy_tx_ctrl* phy_tx_eidle* phy_tx_pstate_req* phy_rx_pstate_req*}]
set apb_outputs [get_ports {s_apb_prdata* s_apb_pready s_apb_pslverr}]

# A fifth of the period outside the block on the slow path, as in synthesis,
# so the flit path from s_tx_data to phy_tx_data keeps three fifths.
set port_max [expr {$clock_period * 0.2}]

# Budgets at the Olivares-RPL boundary, shared with its layout constraints
# (both interface specifications, section Integration). m_rx_data leaves the
# flit register through an inverter and must arrive by 600 ps. The other
# outputs to the layer must arrive by 1,100 ps. Some of them are gated with
# rst_n, and s_tx_ready is formed from phy_tx_pstate, so they follow inputs
# that arrive a fifth of the period after the clock. The layer forms
# ll_quiesce_ack combinationally from a transaction-layer input, and it
# arrives by 1,700 ps. s_tx_ready is due by 1,050 ps, earlier than the other
# outputs to the layer, because it passes the layer and its transaction layer
# and comes back as ll_quiesce_ack in the same cycle.
set flit_output_max [expr {$clock_period - 600}]
set link_output_max [expr {$clock_period - 1100}]
set ready_output_max [expr {$clock_period - 1050}]
set quiesce_ack_max 1700

# Fastest outside path: a launching flop next to the port on the input side,
# whose clock-to-Q is 32 ps at BC for the smallest ASAP7 flop, and a
# capturing flop with 20 ps of hold on the output side. At the Olivares-RPL
# boundary both blocks take the hold split of the interface specifications,
# section Integration: every signal keeps its old value until 30 ps after
# the clock, so our outputs to the layer must hold that long.
set input_min 30
set output_min -20
set layer_output_min -30

# Port delays count from the clock at our own flops, not at the clock port.
# The link layer and the PHY sit on the same clock tree as we do, and the
# top level must balance their flops with ours. Counted from the port, the
# 400 ps or so of our own tree would turn every input into a hold violation
# that the top level does not have. Any flop of the register file serves as
# the reference, since none of them is behind a clock gate.
set clock_reference [lindex [get_pins u_regs/*/CLK] 0]

foreach {group max} [list \
  $reset $port_max \
  $link_inputs $port_max \
  $quiesce_ack $quiesce_ack_max \
  $phy_inputs $port_max \
  $apb_inputs $port_max] {
  set_input_delay -clock clk -reference_pin $clock_reference -max $max $group
  set_input_delay -clock clk -reference_pin $clock_reference -min $input_min $group
}

foreach {group max min} [list \
  $flit_outputs $flit_output_max $layer_output_min \
  $ready_output $ready_output_max $layer_output_min \
  $link_outputs $link_output_max $layer_output_min \
  $irq $port_max $output_min \
  $phy_outputs $port_max $output_min \
  $apb_outputs $port_max $output_min] {
  set_output_delay -clock clk -reference_pin $clock_reference -max $max $group
  set_output_delay -clock clk -reference_pin $clock_reference -min $min $group
}

foreach group [list $reset $link_inputs $quiesce_ack $phy_inputs $apb_inputs] {
  set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $group
}
foreach group [list $flit_outputs $ready_output $link_outputs $irq $phy_outputs $apb_outputs] {
  set_load 2.0 $group
}

# The reset fans out to every flop and stays unbuffered until the resizer
# runs after global placement. Its paths are cut for placement so that one
# unbuffered net does not steer it, and the hook before clock tree synthesis
# removes this exception again.
set_false_path -from $reset
