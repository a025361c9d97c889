// ============================================================================
// nvu_cir.f : CIR unit file list
// ============================================================================
+incdir+rtl/include
rtl/lib/sim/nvu_ram_1p.v
rtl/lib/sim/nvu_ram_2p.v
rtl/cir/nvu_cir_ctrl.v
rtl/cir/nvu_cir_map.v
rtl/cir/nvu_cir_route.v
rtl/cir/nvu_cir_bank.v
rtl/cir/nvu_cir_dsp.v
rtl/cir/nvu_cir_res.v
rtl/cir/nvu_cir.v
