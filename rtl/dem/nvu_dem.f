// ============================================================================
// nvu_dem.f : data receiver file list
// ============================================================================
+incdir+rtl/include
rtl/dem/nvu_dem_finger.v
rtl/dem/nvu_dem_sched.v
rtl/dem/nvu_dem_rake.v
rtl/dem/nvu_dem_soft.v
rtl/dem/nvu_dem_phase.v
rtl/dem/nvu_dem_vit.v
rtl/dem/nvu_dem_rs_solve.v
rtl/dem/nvu_dem_rs.v
rtl/dem/nvu_dem_crc.v
rtl/dem/nvu_dem_frame.v
rtl/dem/nvu_dem.v
