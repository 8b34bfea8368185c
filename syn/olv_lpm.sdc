# Olivares-LPM timing constraints, one 320 MHz clock (times in ps)

set clock_period 3125
create_clock -name clk -period $clock_period [get_ports clk]

# Every port is budgeted a fifth of the period outside the block on its slow
# path. That leaves three fifths for the combinational flit path from
# s_tx_data to phy_tx_data and for the APB read mux.
set port_max [expr {$clock_period * 0.2}]
set input_min 30
set output_min -20

set inputs [get_ports {
  rst_n
  s_tx_valid
  s_tx_data*
  m_rx_ready
  ll_quiesce_ack
  ll_retrain_req
  phy_tx_pstate[*]
  phy_rx_data*
  phy_rx_ctrl*
  phy_rx_lock*
  phy_rx_eidle*
  phy_rx_pstate[*]
  s_apb_psel
  s_apb_penable
  s_apb_pwrite
  s_apb_paddr*
  s_apb_pwdata*
}]

set outputs [get_ports {
  s_tx_ready
  m_rx_valid
  m_rx_data*
  ll_quiesce_req
  ll_link_up
  ll_rx_drop
  irq
  phy_tx_data*
  phy_tx_ctrl*
  phy_tx_eidle*
  phy_tx_pstate_req*
  phy_rx_pstate_req*
  s_apb_prdata*
  s_apb_pready
  s_apb_pslverr
}]

set_input_delay -clock clk -max $port_max $inputs
set_input_delay -clock clk -min $input_min $inputs
set_output_delay -clock clk -max $port_max $outputs
set_output_delay -clock clk -min $output_min $outputs

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2.0 $outputs
