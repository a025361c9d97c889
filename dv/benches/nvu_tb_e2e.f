// ============================================================================
// nvu_tb_e2e.f : two-device end-to-end ranging bench
// ============================================================================
+incdir+rtl/include
+incdir+dv/tb
+incdir+dv/tests/cases
+define+NVU_TB_TIME_PATH=u_seq.cyc_q
-f rtl/nvu_top.f
-f dv/checkers/checkers.f
dv/checkers/nvu_top_chk.sv
dv/tb/nvu_apb_host.sv
dv/tb/nvu_channel_model.sv
dv/tb/nvu_adc_model.sv
dv/tb/nvu_peer_model.sv
dv/tb/nvu_tb_e2e.sv
dv/tb/nvu_tb_cfo_trace.sv
dv/tb/nvu_tb_cir_trace.sv
dv/tb/nvu_tb_seq_trace.sv
dv/tb/nvu_tb_sfd_trace.sv
dv/tb/nvu_tb_dem_trace.sv
dv/tb/nvu_tb_fp_trace.sv
dv/tb/nvu_tb_marker_trace.sv
