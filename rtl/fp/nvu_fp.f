// ============================================================================
// nvu_fp.f : first-path unit file list
// ============================================================================
+incdir+rtl/include
rtl/fp/nvu_fp_mag.v
rtl/fp/nvu_fp_chain.v
rtl/fp/nvu_fp_search.v
rtl/fp/nvu_fp.v
