// ============================================================================
// nvu_host.f : register file file list
// ============================================================================
+incdir+rtl/include
rtl/lib/sim/nvu_ram_1p.v
rtl/host/nvu_host_apb.v
rtl/host/nvu_host_cfg.v
rtl/host/nvu_host_buf.v
rtl/host/nvu_host_res.v
rtl/host/nvu_host.v
