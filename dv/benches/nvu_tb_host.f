// ============================================================================
// nvu_tb_host.f : result set, buffer and window bench
// ============================================================================
+incdir+rtl/include
+incdir+dv/tb
-f rtl/nvu_top.f
-f dv/checkers/checkers.f
dv/tb/nvu_apb_host.sv
dv/tb/nvu_tb_host.sv
// The tests are short and the inlined test tasks take many minutes to optimize
-CFLAGS -O0
