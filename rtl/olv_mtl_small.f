// Olivares-MTL, test build (small)
+incdir+rtl
-GNUM_TAGS=32
-GID_W=4
-GCPL_DEPTH=8
rtl/olv_mtl.v
rtl/olv_mtl_clock_gate.v
rtl/olv_mtl_cpl.v
rtl/olv_mtl_hazard.v
rtl/olv_mtl_regs.v
rtl/olv_mtl_req.v
rtl/olv_mtl_rx.v
rtl/olv_mtl_tx.v
