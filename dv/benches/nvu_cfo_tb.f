// ============================================================================
// nvu_cfo_tb.f : nvu_cfo unit bench file list
// ============================================================================
+incdir+rtl/include
-f rtl/cfo/nvu_cfo.f
-f dv/checkers/checkers.f
dv/tb/nvu_cfo_tb.sv
