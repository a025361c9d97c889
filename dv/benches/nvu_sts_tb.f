// ============================================================================
// nvu_sts_tb.f : nvu_sts unit bench file list
// ============================================================================
+incdir+rtl/include
-f rtl/sts/nvu_sts.f
-f dv/checkers/checkers.f
dv/tb/nvu_sts_tb.sv
