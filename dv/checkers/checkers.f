// ============================================================================
// checkers.f : bound assertion checkers
// ============================================================================
dv/checkers/nvu_seq_chk.sv
dv/checkers/nvu_host_chk.sv
dv/checkers/nvu_tx_chk.sv
dv/checkers/nvu_rfe_chk.sv
dv/checkers/nvu_acq_chk.sv
dv/checkers/nvu_cir_chk.sv
dv/checkers/nvu_fp_chk.sv
dv/checkers/nvu_sfd_chk.sv
dv/checkers/nvu_cfo_chk.sv
dv/checkers/nvu_sts_chk.sv
dv/checkers/nvu_dem_chk.sv
dv/checkers/nvu_top_cov.sv
