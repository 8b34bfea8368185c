# Stacked port constraints, one 320 MHz clock (times in ps)

set clock_period 3125
create_clock -name clk -period $clock_period [get_ports clk]

# The outer ports get the fifth of the period that each block gives its own
# ports. Paths between the blocks are not constrained here: they are timed
# whole, from flop to flop, and the run reports where they cross.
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
