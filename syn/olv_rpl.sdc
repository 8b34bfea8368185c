# Olivares-RPL timing constraints, one 320 MHz clock (times in ps)

set clock_period 3125
create_clock -name clk -period $clock_period [get_ports clk]

# Every port is budgeted a fifth of the period outside the block on its slow
# path, as in Olivares-LPM. The same file serves the transmit and receive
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

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2.0 $outputs

# No timing exceptions: every path of the block is a single-cycle path of clk.
