// ============================================================================
// nvu_rfe.f : receive front end file list
// ============================================================================
+incdir+rtl/include
rtl/lib/sim/nvu_ram_2p.v
rtl/rfe/nvu_rfe_sin_rom.v
rtl/rfe/nvu_rfe_nco.v
rtl/rfe/nvu_rfe_dc.v
rtl/rfe/nvu_rfe_rot.v
rtl/rfe/nvu_rfe_agc.v
rtl/rfe/nvu_rfe_dly.v
rtl/rfe/nvu_rfe.v
