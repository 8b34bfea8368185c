// Olivares-RPL, test build (rx256)
+incdir+rtl
-GRX_DEPTH=256
rtl/olv_rpl.v
rtl/olv_rpl_clock_gate.v
rtl/olv_rpl_crc.v
rtl/olv_rpl_link.v
rtl/olv_rpl_ram_1p.v
rtl/olv_rpl_ram_1r1w.v
rtl/olv_rpl_regs.v
rtl/olv_rpl_replay.v
rtl/olv_rpl_rx.v
rtl/olv_rpl_rxbuf.v
rtl/olv_rpl_seq.v
rtl/olv_rpl_tx.v
rtl/olv_rpl_write_decode.v
