// ============================================================================
// nvu_tx.f : transmitter file list
// ============================================================================
+incdir+rtl/include
rtl/dem/nvu_dem_crc.v
rtl/tx/nvu_tx_rs.v
rtl/tx/nvu_tx_mod.v
rtl/tx/nvu_tx_data.v
rtl/tx/nvu_tx.v
