// ============================================================================
// nvu_seq.f : frame sequencer file list
// ============================================================================
+incdir+rtl/include
rtl/seq/nvu_seq_ts.v
rtl/seq/nvu_seq.v
