[tasks]
states
progress
withdraw
committed
answer
cover
cover_answer

[options]
states: mode prove
progress: mode prove
withdraw: mode prove
committed: mode prove
answer: mode prove
cover: mode cover
cover: depth 40
cover_answer: mode cover
cover_answer: depth 40

[engines]
states: abc pdr
progress: abc pdr
withdraw: abc pdr
committed: abc pdr
answer: abc pdr
cover: smtbmc yices
cover_answer: smtbmc yices

[script]
states: read_verilog -formal -DCHECK_STATES -I. olv_lpm_defs.vh power_lanes.v
progress: read_verilog -formal -DCHECK_PROGRESS -I. olv_lpm_defs.vh power_lanes.v
withdraw: read_verilog -formal -DCHECK_WITHDRAW -I. olv_lpm_defs.vh power_lanes.v
committed: read_verilog -formal -DCHECK_COMMITTED -I. olv_lpm_defs.vh power_lanes.v
answer: read_verilog -formal -DCHECK_ANSWER -I. olv_lpm_defs.vh power_lanes.v
cover: read_verilog -formal -I. olv_lpm_defs.vh power_lanes.v
cover_answer: read_verilog -formal -DCHECK_ANSWER -I. olv_lpm_defs.vh power_lanes.v
read_verilog -formal -I. olv_lpm_crc8.v olv_lpm_tx.v olv_lpm_width.v olv_lpm_activity.v olv_lpm_power_l1.v olv_lpm_power.v
prep -top power_lanes
committed: flatten
committed: connect -set l1_state dut.u_l1.state_reg
committed: connect -set l1_timer dut.u_l1.timer_reg
committed: connect -set retrain_kept dut.retrain_kept_reg
committed: connect -set wake_pending dut.u_l1.wake_pending_reg
committed: connect -set tx_timer u_activity.tx_count_reg
committed: connect -set rx_timer u_activity.rx_count_reg
committed: connect -set idle_timer u_activity.l1_count_reg
async2sync

[files]
../../rtl/olv_lpm_defs.vh
../../rtl/olv_lpm_crc8.v
../../rtl/olv_lpm_tx.v
../../rtl/olv_lpm_width.v
../../rtl/olv_lpm_activity.v
../../rtl/olv_lpm_power_l1.v
../../rtl/olv_lpm_power.v
power_lanes.v
