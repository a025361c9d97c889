// ============================================================================
// nvu_tb_rx.f : top-level receive bench file list
// ============================================================================
+incdir+rtl/include
-f rtl/nvu_top.f
-f dv/checkers/checkers.f
dv/tb/nvu_apb_host.sv
dv/tb/nvu_channel_model.sv
dv/tb/nvu_adc_model.sv
dv/tb/nvu_tb_rx.sv
