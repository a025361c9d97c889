// ============================================================================
// nvu_sfd.v : SFD detection and frame timing reference
// ============================================================================
module nvu_sfd (
    clk,
    rst_n,
    seq_phase,
    seq_abort,
    acq_detect,
    acq_peak_time,
    acq_slot,
    acq_corr_i,
    acq_corr_q,
    acq_corr_valid,
    acq_corr_cyc,
    cfo_coarse_done,
    cfo_slip,
    cfo_slip_dir,
    cfo_slip_lane,
    cfo_rate,
    cfg_prf,
    cfg_code_len,
    cfg_sfd_len,
    cfg_cir_peak,
    cfg_sfd,
    cfg_det,
    cfg_acq_m,
    host_sfd_tbl,
    dem_tpl_addr,
    sfd_tpl_data,
    sfd_acc_start,
    sfd_acc_time,
    sfd_acc_freeze,
    sfd_acc_resume,
    sfd_acc_on,
    sfd_commit,
    sfd_confirm,
    sfd_cancel,
    sfd_rmarker,
    sfd_rmarker_skip,
    sfd_proj_valid,
    sfd_proj_i,
    sfd_proj_q,
    sfd_proj_tpl,
    sfd_acc_count,
    sfd_acc_sym,
    sfd_acc_neg,
    sfd_acc_zero,
    sfd_acc_wt,
    sfd_check_pend,
    sfd_check_pass,
    sfd_restart,
    sfd_abandon
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_acq_defs.vh"
  `include "nvu_rfe_defs.vh"
  `include "nvu_cfo_defs.vh"
  `include "nvu_sfd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LANE_BUS_W = NVU_LANES * NVU_CORR_W;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;

  // Sequencer
  input wire [NVU_PHASE_W-1:0] seq_phase;
  input wire seq_abort;

  // Acquisition
  input wire acq_detect;
  input wire [NVU_TIME_W-1:0] acq_peak_time;
  // The slot is implied by the peak time
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [NVU_ACQ_SLOT_W-1:0] acq_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [LANE_BUS_W-1:0] acq_corr_i;
  input wire [LANE_BUS_W-1:0] acq_corr_q;
  input wire acq_corr_valid;
  input wire [NVU_CYC_W-1:0] acq_corr_cyc;

  // Offset tracker
  input wire cfo_coarse_done;
  input wire cfo_slip;
  input wire cfo_slip_dir;
  input wire [NVU_LANE_W-1:0] cfo_slip_lane;
  input wire [NVU_CFO_RATE_W-1:0] cfo_rate;

  // Active set and table
  input wire cfg_prf;
  input wire cfg_code_len;
  input wire cfg_sfd_len;
  input wire [NVU_TAP_W-1:0] cfg_cir_peak;
  input wire [NVU_APB_DW-1:0] cfg_sfd;
  input wire [NVU_APB_DW-1:0] cfg_det;
  input wire [NVU_M_W-1:0] cfg_acq_m;
  input wire [NVU_SFD_TBL_W-1:0] host_sfd_tbl;

  // Template read port
  input wire [NVU_SFD_TAP_AW-1:0] dem_tpl_addr;
  output wire [2*NVU_CIR_W-1:0] sfd_tpl_data;

  // CIR commands and frame timing
  output wire sfd_acc_start;
  output wire [NVU_SMPT_W-1:0] sfd_acc_time;
  output wire sfd_acc_freeze;
  output wire sfd_acc_resume;
  output wire sfd_acc_on;
  output wire sfd_commit;
  output wire sfd_confirm;
  output wire sfd_cancel;
  output wire [NVU_TIME_W-1:0] sfd_rmarker;
  output wire sfd_rmarker_skip;

  // Projection and count
  output wire sfd_proj_valid;
  output wire [NVU_SFD_PROJ_W-1:0] sfd_proj_i;
  output wire [NVU_SFD_PROJ_W-1:0] sfd_proj_q;
  output wire sfd_proj_tpl;
  output wire [NVU_ACCCNT_W-1:0] sfd_acc_count;
  output wire sfd_acc_sym;
  output wire [NVU_SFD_MAX-1:0] sfd_acc_neg;
  output wire [NVU_SFD_MAX-1:0] sfd_acc_zero;
  output wire sfd_acc_wt;

  // Detection check
  output wire sfd_check_pend;
  output wire sfd_check_pass;
  output wire sfd_restart;
  output wire sfd_abandon;

  // ==========================================================================
  // Internal nets
  // ==========================================================================
  localparam [NVU_CYC_W-1:0] CORR_LAT = NVU_ACQ_CORR_LAT[NVU_CYC_W-1:0];
  localparam integer DLY_BACK = NVU_ACQ_CORR_LAT - NVU_RFE_DLY_CYC;
  localparam [NVU_CYC_W-1:0] DLY_LAT = DLY_BACK[NVU_CYC_W-1:0];

  wire [NVU_CYC_W-1:0] rfe_cyc = acq_corr_cyc + CORR_LAT;
  wire [NVU_CYC_W-1:0] rfe_dly_cyc = acq_corr_cyc + DLY_LAT;

  wire win_clear;
  wire proj_clear;
  wire seek_go;
  wire [NVU_SMPT_W-1:0] seek_peak;
  wire [NVU_SFD_N_W-1:0] sym_len;
  wire sfd_long;
  wire [NVU_SFD_TBL_W-1:0] sfd_tbl;
  wire [7:0] thr_end;
  wire [7:0] thr_tern;
  wire tpl_frozen;
  wire [NVU_SFD_IDX_W-1:0] acc_sym;
  wire sfd_follow;
  wire acc_live;
  wire acc_void;
  wire cmd_freeze;
  wire cmd_resume;
  wire [NVU_SFD_IDX_W-1:0] cmd_sym;
  wire [NVU_SFD_IDX_W-1:0] commit_sym;
  wire slip_prev;
  wire [NVU_SMPT_W-1:0] slip_prev_time;
  wire slip_prev_dir;

  wire slip_evt;
  wire slip_dir;
  wire hold_valid;
  wire [NVU_SMPT_W-1:0] hold_time;
  wire hold_dir;
  wire [NVU_SMPT_W-1:0] next_start;
  wire next_skip;
  wire [NVU_SFD_IDX_W-1:0] next_idx;
  wire win_gap;
  // Observed by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire win_track;
  wire win_step;
  wire sfd_active;
  wire cir_entered;
  wire [NVU_SFD_IDX_W-1:0] cir_sym;
  wire [NVU_SFD_CMD_AW:0] cmd_level;
  wire soft_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  wire hist_clear;
  wire hist_shift;
  wire [NVU_SFD_WT_W*NVU_SFD_SOFT_HIST-1:0] soft_wt;
  wire [NVU_SFD_WT_W-1:0] soft_last;
  wire [NVU_SFD_SCALE_W-1:0] soft_scale;
  wire soft_pass;
  wire signed [NVU_SFD_NP_W-1:0] last_y;
  wire [NVU_SFD_E_W-1:0] last_energy;
  wire signed [NVU_SFD_NP_W-1:0] dec_y;
  wire dec_soft;

  wire chunk_valid;
  wire [NVU_SFD_CHUNK_AW-1:0] chunk_idx;
  wire cir_begin;
  wire [LANE_BUS_W-1:0] chunk_i;
  wire [LANE_BUS_W-1:0] chunk_q;
  wire [NVU_SFD_IDX_W-1:0] chunk_sym;

  wire first_evt;
  wire dec_valid;
  wire [NVU_SFD_IDX_W-1:0] dec_sym;
  wire dec_tpl;
  wire [NVU_SFD_CNT_W-1:0] dec_cnt;
  wire dec_depart;
  wire [NVU_PULSE_W-1:0] dec_tern;

  wire signed [NVU_SFD_YSUM_W-1:0] soft_total;
  wire signed [NVU_SFD_YSUM_W-1:0] dec_ysum;
  wire [NVU_SFD_E_W-1:0] dec_energy;
  wire [3:0] pick_idx;
  wire signed [NVU_SFD_NP_W-1:0] pick_y;
  wire signed [NVU_SFD_NP_W-1:0] pre_y;

  wire det_begin;
  wire det_clear;
  wire [NVU_SFD_CNT_W-1:0] det_syms;
  wire [7:0] det_factor;
  wire det_spread_l2;
  wire tpl_wr_first;
  wire [NVU_SFD_CNT_W-1:0] tpl_wr_count;
  wire [NVU_SFD_E_W-1:0] tpl_energy;
  wire [NVU_SFD_Q_W-1:0] tpl_window_power;
  wire [NVU_SFD_DET_STEP_AW-1:0] det_step;
  wire [NVU_SFD_TPL_W*NVU_SFD_DET_LANES-1:0] det_tpl_i;
  wire [NVU_SFD_TPL_W*NVU_SFD_DET_LANES-1:0] det_tpl_q;
  wire signed [NVU_SFD_TAP_AW:0] det_shift;
  wire shift_go;
  wire rec_begin;


  // ==========================================================================
  // Window tracker
  // ==========================================================================
  nvu_sfd_win u_win (
      .clk           (clk),
      .rst_n         (rst_n),
      .win_clear     (win_clear),
      .win_arm       (sfd_follow),
      .acc_live      (acc_live),
      .acc_time      (sfd_acc_time),
      .acc_ok        (acc_void),
      .seek_go       (seek_go),
      .seek_peak     (seek_peak),
      .win_halt      (sfd_restart),
      .shift_go      (shift_go),
      .shift_by      (det_shift),
      .sym_len       (sym_len),
      .acq_corr_i    (acq_corr_i),
      .acq_corr_q    (acq_corr_q),
      .acq_corr_valid(acq_corr_valid),
      .acq_corr_cyc  (acq_corr_cyc),
      .rfe_cyc       (rfe_cyc),
      .cfo_slip      (cfo_slip),
      .cfo_slip_dir  (cfo_slip_dir),
      .cfo_slip_lane (cfo_slip_lane),
      .slip_evt      (slip_evt),
      .slip_dir      (slip_dir),
      .slip_prev     (slip_prev),
      .slip_prev_time(slip_prev_time),
      .slip_prev_dir (slip_prev_dir),
      .hold_valid    (hold_valid),
      .hold_time     (hold_time),
      .hold_dir      (hold_dir),
      .next_start    (next_start),
      .next_skip     (next_skip),
      .next_idx      (next_idx),
      .win_track     (win_track),
      .win_gap       (win_gap),
      .win_step      (win_step),
      .chunk_valid   (chunk_valid),
      .chunk_idx     (chunk_idx),
      .chunk_i       (chunk_i),
      .chunk_q       (chunk_q),
      .chunk_sym     (chunk_sym)
  );

  // ==========================================================================
  // Template, projection and decision
  // ==========================================================================
  nvu_sfd_proj u_proj (
      .clk             (clk),
      .rst_n           (rst_n),
      .proj_clear      (proj_clear),
      .cfo_coarse_done (cfo_coarse_done),
      .tpl_frozen      (tpl_frozen),
      .thr_end         (thr_end),
      .thr_tern        (thr_tern),
      .chunk_valid     (chunk_valid),
      .chunk_idx       (chunk_idx),
      .chunk_i         (chunk_i),
      .chunk_q         (chunk_q),
      .chunk_sym       (chunk_sym),
      .dem_tpl_addr    (dem_tpl_addr),
      .sfd_tpl_data    (sfd_tpl_data),
      .first_evt       (first_evt),
      .sfd_proj_valid  (sfd_proj_valid),
      .sfd_proj_i      (sfd_proj_i),
      .sfd_proj_q      (sfd_proj_q),
      .sfd_proj_tpl    (sfd_proj_tpl),
      .dec_valid       (dec_valid),
      .dec_sym         (dec_sym),
      .dec_tpl         (dec_tpl),
      .dec_cnt         (dec_cnt),
      .dec_depart      (dec_depart),
      .dec_tern        (dec_tern),
      .soft_pass       (soft_pass),
      .last_y          (last_y),
      .last_energy     (last_energy),
      .dec_y           (dec_y),
      .dec_soft        (dec_soft),
      .soft_total      (soft_total),
      .dec_ysum        (dec_ysum),
      .dec_energy      (dec_energy),
      .tpl_wr_first    (tpl_wr_first),
      .tpl_wr_count    (tpl_wr_count),
      .tpl_energy      (tpl_energy),
      .tpl_window_power(tpl_window_power),
      .det_step        (det_step),
      .det_tpl_i       (det_tpl_i),
      .det_tpl_q       (det_tpl_q)
  );

  // ==========================================================================
  // Detection check
  // ==========================================================================
  nvu_sfd_det u_det (
      .clk             (clk),
      .rst_n           (rst_n),
      .det_clear       (det_clear),
      .det_begin       (det_begin),
      .det_syms        (det_syms),
      .det_factor      (det_factor),
      .det_spread_l2   (det_spread_l2),
      .tpl_wr_first    (tpl_wr_first),
      .tpl_wr_count    (tpl_wr_count),
      .tpl_energy      (tpl_energy),
      .tpl_window_power(tpl_window_power),
      .det_step        (det_step),
      .det_tpl_i       (det_tpl_i),
      .det_tpl_q       (det_tpl_q),
      .det_shift       (det_shift),
      .sfd_check_pend  (sfd_check_pend),
      .sfd_check_pass  (sfd_check_pass),
      .sfd_restart     (sfd_restart),
      .sfd_abandon     (sfd_abandon)
  );

  // ==========================================================================
  // Soft commit sum
  // ==========================================================================
  nvu_sfd_soft u_soft (
      .clk        (clk),
      .rst_n      (rst_n),
      .soft_clear (hist_clear),
      .hist_shift (hist_shift),
      .dec_y      (dec_y),
      .soft_wt    (soft_wt),
      .soft_last  (soft_last),
      .soft_scale (soft_scale),
      .last_y     (last_y),
      .last_energy(last_energy),
      .soft_pass  (soft_pass),
      .soft_busy  (soft_busy),
      .soft_total (soft_total),
      .pick_idx   (pick_idx),
      .pick_y     (pick_y),
      .pre_long   (sfd_long),
      .pre_y      (pre_y)
  );

  // ==========================================================================
  // Drift lead of the first window
  // ==========================================================================
  wire signed [NVU_SFD_TAP_AW:0] seek_lead;

  nvu_sfd_lead u_lead (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_prf     (cfg_prf),
      .cfg_code_len(cfg_code_len),
      .cfg_acq_m   (cfg_acq_m),
      .cfo_rate    (cfo_rate),
      .lead        (seek_lead)
  );

  // ==========================================================================
  // Control
  // ==========================================================================
  nvu_sfd_ctrl u_ctrl (
      .clk             (clk),
      .rst_n           (rst_n),
      .seq_phase       (seq_phase),
      .seq_abort       (seq_abort),
      .acq_detect      (acq_detect),
      .acq_peak_time   (acq_peak_time),
      .seek_lead       (seek_lead),
      .cfg_prf         (cfg_prf),
      .cfg_code_len    (cfg_code_len),
      .cfg_sfd_len     (cfg_sfd_len),
      .cfg_cir_peak    (cfg_cir_peak),
      .cfg_sfd         (cfg_sfd),
      .cfg_det         (cfg_det),
      .host_sfd_tbl    (host_sfd_tbl),
      .rfe_cyc         (rfe_cyc),
      .rfe_dly_cyc     (rfe_dly_cyc),
      .slip_evt        (slip_evt),
      .slip_prev       (slip_prev),
      .slip_prev_time  (slip_prev_time),
      .slip_prev_dir   (slip_prev_dir),
      .slip_dir        (slip_dir),
      .hold_valid      (hold_valid),
      .hold_time       (hold_time),
      .hold_dir        (hold_dir),
      .next_start      (next_start),
      .next_skip       (next_skip),
      .next_idx        (next_idx),
      .win_gap         (win_gap),
      .first_evt       (first_evt),
      .dec_valid       (dec_valid),
      .dec_sym         (dec_sym),
      .dec_tpl         (dec_tpl),
      .dec_cnt         (dec_cnt),
      .dec_depart      (dec_depart),
      .dec_tern        (dec_tern),
      .dec_soft        (dec_soft),
      .dec_y           (dec_y),
      .dec_ysum        (dec_ysum),
      .dec_energy      (dec_energy),
      .pick_y          (pick_y),
      .pick_idx        (pick_idx),
      .pre_y           (pre_y),
      .check_pass      (sfd_check_pass),
      .check_restart   (sfd_restart),
      .check_abandon   (sfd_abandon),
      .det_begin       (det_begin),
      .det_clear       (det_clear),
      .det_syms        (det_syms),
      .det_factor      (det_factor),
      .det_spread_l2   (det_spread_l2),
      .shift_go        (shift_go),
      .rec_begin       (rec_begin),
      .win_clear       (win_clear),
      .proj_clear      (proj_clear),
      .seek_go         (seek_go),
      .seek_peak       (seek_peak),
      .sym_len         (sym_len),
      .sfd_long        (sfd_long),
      .sfd_tbl         (sfd_tbl),
      .thr_end         (thr_end),
      .thr_tern        (thr_tern),
      .tpl_frozen      (tpl_frozen),
      .hist_clear      (hist_clear),
      .hist_shift      (hist_shift),
      .soft_wt         (soft_wt),
      .soft_last       (soft_last),
      .soft_scale      (soft_scale),
      .acc_sym         (acc_sym),
      .sfd_active      (sfd_active),
      .sfd_follow      (sfd_follow),
      .acc_live        (acc_live),
      .acc_void        (acc_void),
      .cmd_freeze      (cmd_freeze),
      .cmd_resume      (cmd_resume),
      .cmd_sym         (cmd_sym),
      .commit_sym      (commit_sym),
      .sfd_acc_start   (sfd_acc_start),
      .sfd_acc_time    (sfd_acc_time),
      .sfd_commit      (sfd_commit),
      .sfd_confirm     (sfd_confirm),
      .sfd_cancel      (sfd_cancel),
      .sfd_rmarker     (sfd_rmarker),
      .sfd_rmarker_skip(sfd_rmarker_skip)
  );

  // ==========================================================================
  // CIR command timing and count
  // ==========================================================================
  nvu_sfd_rec u_rec (
      .clk           (clk),
      .rst_n         (rst_n),
      .rec_clear     (proj_clear),
      .rec_start     (rec_begin),
      .rfe_dly_cyc   (rfe_dly_cyc),
      .sym_len       (sym_len),
      .sfd_long      (sfd_long),
      .sfd_tbl       (sfd_tbl),
      .acc_sym       (acc_sym),
      .cmd_freeze    (cmd_freeze),
      .cmd_resume    (cmd_resume),
      .cmd_sym       (cmd_sym),
      .commit_sym    (commit_sym),
      .sfd_acc_start (sfd_acc_start),
      .sfd_acc_time  (sfd_acc_time),
      .sfd_confirm   (sfd_confirm),
      .sfd_cancel    (sfd_cancel),
      .slip_evt      (slip_prev),
      .slip_dir      (slip_prev_dir),
      .sfd_acc_freeze(sfd_acc_freeze),
      .sfd_acc_resume(sfd_acc_resume),
      .cir_begin     (cir_begin),
      .cir_entered   (cir_entered),
      .cir_sym       (cir_sym),
      .cir_acc_on    (sfd_acc_on),
      .cmd_level     (cmd_level),
      .sfd_acc_count (sfd_acc_count),
      .sfd_acc_neg   (sfd_acc_neg),
      .sfd_acc_zero  (sfd_acc_zero),
      .sfd_acc_wt    (sfd_acc_wt)
  );

  assign sfd_acc_sym = cir_begin;

endmodule
