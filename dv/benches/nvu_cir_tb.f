// ============================================================================
// nvu_cir_tb.f : nvu_cir unit bench file list
// ============================================================================
+incdir+rtl/include
-f rtl/cir/nvu_cir.f
-f dv/checkers/checkers.f
dv/tb/nvu_cir_tb.sv
