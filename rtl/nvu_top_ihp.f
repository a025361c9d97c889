// ============================================================================
// nvu_top_ihp.f : IHP SG13G2 build file list
// ============================================================================
+incdir+rtl/include
rtl/lib/ihp/nvu_rst_sync.v
rtl/lib/ihp/nvu_ram_1p.v
rtl/lib/ihp/nvu_ram_2p.v
rtl/seq/nvu_seq_ts.v
rtl/seq/nvu_seq.v
rtl/host/nvu_host_apb.v
rtl/host/nvu_host_cfg.v
rtl/host/nvu_host_buf.v
rtl/host/nvu_host_res.v
rtl/host/nvu_host.v
rtl/dem/nvu_dem_crc.v
rtl/tx/nvu_tx_rs.v
rtl/tx/nvu_tx_mod.v
rtl/tx/nvu_tx_data.v
rtl/tx/nvu_tx_sts.v
rtl/tx/nvu_tx.v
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
rtl/sfd/nvu_sfd_det.v
rtl/sfd/nvu_sfd_lead.v
rtl/sfd/nvu_sfd_ctrl.v
rtl/sfd/nvu_sfd_rec.v
rtl/sfd/nvu_sfd.v
rtl/cfo/nvu_cfo_cordic.v
rtl/cfo/nvu_cfo_loop.v
rtl/cfo/nvu_cfo_drift.v
rtl/cfo/nvu_cfo_mean.v
rtl/cfo/nvu_cfo_width.v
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
rtl/fp/nvu_fp_refer.v
rtl/fp/nvu_fp_trust.v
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
