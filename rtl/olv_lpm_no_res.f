// Olivares-LPM, build without the residency counters
+incdir+rtl
-GHAS_RESIDENCY=0
rtl/olv_lpm.v
rtl/olv_lpm_activity.v
rtl/olv_lpm_clock_gate.v
rtl/olv_lpm_counters.v
rtl/olv_lpm_crc8.v
rtl/olv_lpm_power.v
rtl/olv_lpm_power_l1.v
rtl/olv_lpm_regs.v
rtl/olv_lpm_retrain.v
rtl/olv_lpm_rx.v
rtl/olv_lpm_rx_decode.v
rtl/olv_lpm_rx_deskew.v
rtl/olv_lpm_rx_flit.v
rtl/olv_lpm_rx_lane.v
rtl/olv_lpm_tx.v
rtl/olv_lpm_width.v
