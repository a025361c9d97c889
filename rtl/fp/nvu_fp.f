// ============================================================================
// nvu_fp.f : first-path unit file list
// ============================================================================
+incdir+rtl/include
rtl/fp/nvu_fp_mag.v
rtl/fp/nvu_fp_chain.v
rtl/fp/nvu_fp_search.v
rtl/fp/nvu_fp_tpl_rom.v
rtl/fp/nvu_fp_div.v
rtl/fp/nvu_fp_cordic.v
rtl/fp/nvu_fp_refine.v
rtl/fp/nvu_fp_refer.v
rtl/fp/nvu_fp_trust.v
rtl/fp/nvu_fp.v
