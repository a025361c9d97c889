// ============================================================================
// nvu_tx.f : transmitter file list
// ============================================================================
+incdir+rtl/include
rtl/tx/nvu_tx.v
