// ============================================================================
// nvu_tb_top_net.f : top-level bench with unit netlists
// ============================================================================
// nvu_host, nvu_seq and nvu_tx come from their own netlists in NVU_NET_DIR,
// every other unit from the RTL. The cell models in NVU_NET_DIR are a copy
// of the PDK's that syn/netlist.sh adapts to Verilator.
+incdir+rtl/include
+incdir+dv/tb
+incdir+dv/tests/cases
+define+FUNCTIONAL

// RTL units
rtl/lib/sim/nvu_rst_sync.v
rtl/lib/sim/nvu_ram_1p.v
rtl/lib/sim/nvu_ram_2p.v
rtl/dem/nvu_dem_crc.v
rtl/sts/nvu_sts_sbox.v
rtl/sts/nvu_sts_aes.v
rtl/sts/nvu_sts_ks.v
rtl/sts/nvu_sts_track.v
rtl/sts/nvu_sts_cir.v
rtl/sts/nvu_sts.v
rtl/rfe/nvu_rfe_sin_rom.v
rtl/rfe/nvu_rfe_nco.v
rtl/rfe/nvu_rfe_dc.v
rtl/rfe/nvu_rfe_rot.v
rtl/rfe/nvu_rfe_agc.v
rtl/rfe/nvu_rfe_dly.v
rtl/rfe/nvu_rfe.v
rtl/acq/nvu_acq_tree.v
rtl/acq/nvu_acq_stat.v
rtl/acq/nvu_acq_det.v
rtl/acq/nvu_acq.v
rtl/cir/nvu_cir_ctrl.v
rtl/cir/nvu_cir_map.v
rtl/cir/nvu_cir_route.v
rtl/cir/nvu_cir_bank.v
rtl/cir/nvu_cir_dsp.v
rtl/cir/nvu_cir_res.v
rtl/cir/nvu_cir.v
rtl/sfd/nvu_sfd_win.v
rtl/sfd/nvu_sfd_proj.v
rtl/sfd/nvu_sfd_soft.v
rtl/sfd/nvu_sfd_ctrl.v
rtl/sfd/nvu_sfd_rec.v
rtl/sfd/nvu_sfd.v
rtl/cfo/nvu_cfo_cordic.v
rtl/cfo/nvu_cfo_loop.v
rtl/cfo/nvu_cfo_drift.v
rtl/cfo/nvu_cfo_res.v
rtl/cfo/nvu_cfo_fit.v
rtl/cfo/nvu_cfo_time.v
rtl/cfo/nvu_cfo_term.v
rtl/cfo/nvu_cfo.v
rtl/fp/nvu_fp_mag.v
rtl/fp/nvu_fp_chain.v
rtl/fp/nvu_fp_search.v
rtl/fp/nvu_fp_tpl_rom.v
rtl/fp/nvu_fp_div.v
rtl/fp/nvu_fp_cordic.v
rtl/fp/nvu_fp_refine.v
rtl/fp/nvu_fp.v
rtl/dem/nvu_dem_finger.v
rtl/dem/nvu_dem_sched.v
rtl/dem/nvu_dem_rake.v
rtl/dem/nvu_dem_soft.v
rtl/dem/nvu_dem_phase.v
rtl/dem/nvu_dem_vit.v
rtl/dem/nvu_dem_rs_solve.v
rtl/dem/nvu_dem_rs.v
rtl/dem/nvu_dem_frame.v
rtl/dem/nvu_dem.v
rtl/nvu_top.v

// Unit netlists and PDK models
${NVU_NET_DIR}/nvu_host.v
${NVU_NET_DIR}/nvu_seq.v
${NVU_NET_DIR}/nvu_tx.v
${NVU_NET_DIR}/sg13g2_stdcell.v
${PDK_ROOT}/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog/sg13g2_udp.v
${PDK_ROOT}/ihp-sg13g2/libs.ref/sg13g2_sram/verilog/RM_IHPSG13_1P_core_behavioral_bm_bist.v
${PDK_ROOT}/ihp-sg13g2/libs.ref/sg13g2_sram/verilog/RM_IHPSG13_1P_256x32_c2_bm_bist.v

// Checkers of the RTL units
dv/checkers/nvu_rfe_chk.sv
dv/checkers/nvu_acq_chk.sv
dv/checkers/nvu_cir_chk.sv
dv/checkers/nvu_fp_chk.sv
dv/checkers/nvu_sfd_chk.sv
dv/checkers/nvu_cfo_chk.sv
dv/checkers/nvu_sts_chk.sv
dv/checkers/nvu_dem_chk.sv
dv/checkers/nvu_top_cov.sv

// Bench
dv/tb/nvu_apb_host.sv
dv/tb/nvu_tb_top.sv
