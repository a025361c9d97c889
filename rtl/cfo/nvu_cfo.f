// ============================================================================
// nvu_cfo.f : offset tracker file list
// ============================================================================
+incdir+rtl/include
rtl/lib/sim/nvu_ram_2p.v
rtl/cfo/nvu_cfo_cordic.v
rtl/cfo/nvu_cfo_loop.v
rtl/cfo/nvu_cfo_drift.v
rtl/cfo/nvu_cfo_mean.v
rtl/cfo/nvu_cfo_width.v
rtl/cfo/nvu_cfo_res.v
rtl/cfo/nvu_cfo_fit.v
rtl/cfo/nvu_cfo_time.v
rtl/cfo/nvu_cfo_term.v
rtl/cfo/nvu_cfo.v
