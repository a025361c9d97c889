// ============================================================================
// nvu_acq.f : acquisition file list
// ============================================================================
+incdir+rtl/include
rtl/acq/nvu_acq_tree.v
rtl/acq/nvu_acq_stat.v
rtl/acq/nvu_acq_det.v
rtl/acq/nvu_acq.v
