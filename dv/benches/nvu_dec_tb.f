// ============================================================================
// nvu_dec_tb.f : decoder unit bench file list
// ============================================================================
+incdir+rtl/include
rtl/lib/sim/nvu_ram_2p.v
rtl/dem/nvu_dem_crc.v
rtl/dem/nvu_dem_finger.v
rtl/dem/nvu_dem_vit.v
rtl/dem/nvu_dem_rs_solve.v
rtl/dem/nvu_dem_rs.v
dv/checkers/nvu_dec_chk.sv
dv/tb/nvu_dec_tb.sv
