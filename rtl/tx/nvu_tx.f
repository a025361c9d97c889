// ============================================================================
// nvu_tx.f : transmitter file list
// ============================================================================
+incdir+rtl/include
rtl/tx/nvu_tx_sts.v
rtl/tx/nvu_tx.v
