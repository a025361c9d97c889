// ============================================================================
// nvu_tb_top.f : top-level control, register and TX bench
// ============================================================================
+incdir+rtl/include
+incdir+dv/tb
+incdir+dv/tests/cases
-f rtl/nvu_top.f
-f dv/checkers/checkers.f
dv/tb/nvu_apb_host.sv
dv/tb/nvu_tb_top.sv
