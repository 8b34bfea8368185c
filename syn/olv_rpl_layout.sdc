# Olivares-RPL layout constraints, one 320 MHz clock (times in ps)

set clock_period 3125
create_clock -name clk -period $clock_period [get_ports clk]

# port groups
set reset [get_ports rst_n]

set tl_vc [get_ports {s_tx_vc[*]}]
set tl_payload [get_ports {s_tx_valid s_tx_data[*]}]
set tl_rx_ready [get_ports {m_rx_ready[*]}]
set tl_tx_ready [get_ports s_tx_ready]
set tl_outputs [get_ports {tx_credit[*] tx_credit_two[*] m_rx_valid m_rx_vc[*] m_rx_data[*] tl_up tl_flushed}]

set lpm_data_inputs [get_ports {s_flit_data[*]}]
set lpm_ready [get_ports m_flit_ready]
set lpm_inputs [get_ports {s_flit_valid ll_quiesce_req ll_link_up ll_rx_drop}]
set lpm_outputs [get_ports {m_flit_valid m_flit_data[*] s_flit_ready ll_retrain_req}]
set quiesce_ack [get_ports ll_quiesce_ack]

set apb_inputs [get_ports {s_apb_psel s_apb_penable s_apb_pwrite s_apb_paddr[*] s_apb_pwdata[*]}]
set apb_outputs [get_ports {s_apb_prdata[*] s_apb_pready s_apb_pslverr irq}]

# Maximum delays outside the block
#
# The APB fabric and the reset synchronizer are not specified beyond the
# integration notes, so they get a fifth of the period outside the block, as
# in synthesis.
set outside_max [expr {$clock_period * 0.2}]

# Budgets at the Olivares-MTL boundary, shared with its constraints (both
# interface specifications, section Integration). The transaction layer
# raises s_tx_valid only with our s_tx_ready, and forms m_rx_ready in a few
# gates from its consumers' readies in the same cycle, so both arrive well
# after its registers. s_tx_ready is combinational from m_flit_ready and
# s_tx_vc, and must reach the edge by 1,350 ps. Our other outputs to the
# layer leave registers and must reach the edge by 625 ps, which the layer's
# own constraints take as their input delay.
set tl_vc_valid_by 800
set tl_payload_valid_by 1425
set tl_rx_ready_valid_by 1250
set tl_tx_ready_max [expr {$clock_period - 1350}]
set tl_output_max [expr {$clock_period - 625}]

# Budgets at the Olivares-LPM boundary, shared with its layout constraints
# (both interface specifications, section Integration). s_flit_data comes
# from the LPM's flit register through an inverter and arrives by 600 ps.
# The LPM's other outputs to us arrive by 1,100 ps, because it gates some
# of them with its reset input, which arrives a fifth of the period after
# the clock. Its s_tx_ready, which it forms from a PHY input, is due by
# 1,050 ps, because it goes on through us and the transaction layer.
set lpm_data_input_max 600
set lpm_input_max 1100
set lpm_ready_input_max 1050

# Olivares-LPM closes its own timing with these inputs arriving a fifth of
# the period after the clock, so m_flit_*, s_flit_ready and ll_retrain_req,
# which leave our registers, must reach the edge by then.
set lpm_output_max [expr {$clock_period - $outside_max}]

# ll_quiesce_ack is combinational from s_tx_valid and ll_quiesce_req. It
# must reach the edge by 1,700 ps, which leaves Olivares-LPM 1,425 ps for
# its path from the pin to a flop, and us 275 ps from s_tx_valid. m_flit_ready
# arrives by 1,050 ps and leaves us 300 ps to s_tx_ready. Both paths cross
# the block from pin to pin, so they need room for the wire between pins.
set quiesce_ack_max 1425

# Minimum delays
#
# Fastest outside path: a launching flop at the pin, whose clock-to-Q is
# 32 ps at BC for the smallest ASAP7 flop, and a capturing flop at the pin
# with 20 ps of hold. At the Olivares-LPM boundary both blocks take the hold
# split of the interface specifications, section Integration: every signal
# keeps its old value until 30 ps after the clock, so our outputs to the LPM
# must hold that long.
set input_min 30
set output_min -20
set lpm_output_min -30

# Port delays count from the clock at our own flops, not at the clock port,
# as for Olivares-LPM: the transaction layer and the LPM sit on the same
# clock tree, and the top level balances their flops with ours. Counted from
# the port, our own tree would turn every input into a hold violation that
# the top level does not have. The register file's flops are not behind the
# clock gate, so any of them serves as the reference.
set clock_reference [lindex [get_pins u_regs/*/CLK] 0]

foreach {group max} [list \
  $reset $outside_max \
  $tl_vc $tl_vc_valid_by \
  $tl_payload $tl_payload_valid_by \
  $tl_rx_ready $tl_rx_ready_valid_by \
  $apb_inputs $outside_max \
  $lpm_data_inputs $lpm_data_input_max \
  $lpm_ready $lpm_ready_input_max \
  $lpm_inputs $lpm_input_max] {
  set_input_delay -clock clk -reference_pin $clock_reference -max $max $group
  set_input_delay -clock clk -reference_pin $clock_reference -min $input_min $group
}

foreach {group max min} [list \
  $tl_tx_ready $tl_tx_ready_max $output_min \
  $tl_outputs $tl_output_max $output_min \
  $apb_outputs $outside_max $output_min \
  $lpm_outputs $lpm_output_max $lpm_output_min \
  $quiesce_ack $quiesce_ack_max $lpm_output_min] {
  set_output_delay -clock clk -reference_pin $clock_reference -max $max $group
  set_output_delay -clock clk -reference_pin $clock_reference -min $min $group
}

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2.0 [all_outputs]

# The reset fans out to every flop and stays unbuffered until the resizer
# runs after global placement. Its paths are cut for placement so that one
# unbuffered net does not steer it, and the hook before clock tree synthesis
# removes this exception again.
set_false_path -from $reset
