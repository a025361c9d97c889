// ============================================================================
// nvu_cfo.v : carrier and clock offset tracker
// ============================================================================
module nvu_cfo (
    clk,
    rst_n,
    seq_phase,
    seq_abort,
    seq_rx_start,
    seq_frame_end,
    cfg_prf,
    cfg_code_len,
    cfg_psr,
    cfg_sts_segs,
    cfg_nco_init,
    cfg_cfo,
    acq_detect,
    rfe_dly_cyc,
    sfd_proj_valid,
    sfd_proj_i,
    sfd_proj_q,
    sfd_proj_tpl,
    sfd_acc_start,
    sfd_acc_time,
    sfd_acc_on,
    sfd_acc_sym,
    sfd_acc_neg,
    sfd_acc_zero,
    sfd_acc_wt,
    sfd_commit,
    sfd_confirm,
    sfd_cancel,
    sfd_restart,
    sfd_rmarker,
    sfd_rmarker_skip,
    sts_part_valid,
    sts_part_i,
    sts_part_q,
    dem_phase_valid,
    dem_phase_err,
    cfo_nco_word,
    cfo_nco_load,
    cfo_coarse_done,
    cfo_slip,
    cfo_slip_dir,
    cfo_slip_lane,
    cfo_slip_cnt,
    cfo_rate,
    cfo_ppm,
    cfo_nco_end,
    cfo_res_mean,
    cfo_res_span,
    cfo_res_sts,
    cfo_span_sts,
    cfo_res_tpl,
    cfo_res_valid,
    cfo_res_live,
    cfo_drift_rx,
    cfo_drift_sts,
    cfo_drift_valid
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_cfo_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SETTLE_BACK = NVU_CFO_SETTLE_CYC - 2;
  localparam [NVU_CFO_SETTLE_W-1:0] SETTLE_LAST = SETTLE_BACK[NVU_CFO_SETTLE_W-1:0];

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;

  // Sequencer and active set
  input wire [NVU_PHASE_W-1:0] seq_phase;
  input wire seq_abort;
  input wire seq_rx_start;
  input wire seq_frame_end;
  input wire cfg_prf;
  input wire cfg_code_len;
  input wire [NVU_PSR_W-1:0] cfg_psr;
  input wire [NVU_STSSEG_W-1:0] cfg_sts_segs;
  input wire [NVU_NCO_W-1:0] cfg_nco_init;
  // Bits above HOLD are reserved
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [NVU_APB_DW-1:0] cfg_cfo;
  /* verilator lint_on UNUSEDSIGNAL */

  // Acquisition, delayed stream and frame lock
  input wire acq_detect;
  input wire [NVU_CYC_W-1:0] rfe_dly_cyc;
  input wire sfd_proj_valid;
  input wire [NVU_CFO_PROJ_W-1:0] sfd_proj_i;
  input wire [NVU_CFO_PROJ_W-1:0] sfd_proj_q;
  input wire sfd_proj_tpl;
  input wire sfd_acc_start;
  input wire [NVU_SMPT_W-1:0] sfd_acc_time;
  input wire sfd_acc_on;
  input wire sfd_acc_sym;
  input wire [NVU_SFD_MAX-1:0] sfd_acc_neg;
  input wire [NVU_SFD_MAX-1:0] sfd_acc_zero;
  input wire sfd_acc_wt;
  input wire sfd_commit;
  input wire sfd_confirm;
  // A cancelled frame simply forms no mean
  /* verilator lint_off UNUSEDSIGNAL */
  input wire sfd_cancel;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire sfd_restart;
  input wire [NVU_TIME_W-1:0] sfd_rmarker;
  input wire sfd_rmarker_skip;

  // STS and data phase detectors
  input wire sts_part_valid;
  input wire [2*NVU_CFO_PROJ_W-1:0] sts_part_i;
  input wire [2*NVU_CFO_PROJ_W-1:0] sts_part_q;
  input wire dem_phase_valid;
  input wire [NVU_CFO_ANG_W-1:0] dem_phase_err;

  // NCO, slips and reports
  output wire [NVU_NCO_W-1:0] cfo_nco_word;
  output wire cfo_nco_load;
  output wire cfo_coarse_done;
  output wire cfo_slip;
  output wire cfo_slip_dir;
  output wire [NVU_LANE_W-1:0] cfo_slip_lane;
  output wire [NVU_CFO_SLIP_CNT_W-1:0] cfo_slip_cnt;
  output wire [NVU_CFO_RATE_W-1:0] cfo_rate;
  output wire [NVU_CFO_PPM_W-1:0] cfo_ppm;
  output reg [NVU_NCO_W-1:0] cfo_nco_end;
  output wire [NVU_CFO_REP_W-1:0] cfo_res_mean;
  output wire [NVU_CFO_SPAN_W-1:0] cfo_res_span;
  output wire [NVU_CFO_REP_W-1:0] cfo_res_sts;
  output wire [NVU_CFO_SPAN_W-1:0] cfo_span_sts;
  output wire [NVU_CFO_REP_W-1:0] cfo_res_tpl;
  output wire cfo_res_valid;
  output wire [NVU_CFO_REP_W-1:0] cfo_res_live;
  output wire [NVU_TS_DRIFT_W-1:0] cfo_drift_rx;
  output wire [NVU_TS_DRIFT_W-1:0] cfo_drift_sts;
  output wire cfo_drift_valid;

  // ==========================================================================
  // Configuration and mode constants
  // ==========================================================================
  wire [NVU_CFO_SCALE_W-1:0] cfg_scale = cfg_cfo[15:0];
  wire [NVU_CFO_SHIFT_W-1:0] cfg_kp = cfg_cfo[19:16];
  wire [NVU_CFO_SHIFT_W-1:0] cfg_ki = cfg_cfo[23:20];
  wire hold = cfg_cfo[24];

  wire [NVU_CFO_SCALE_W-1:0] scale = (cfg_scale == 16'd0) ? NVU_CFO_SCALE_DEF : cfg_scale;
  wire [NVU_CFO_SHIFT_W-1:0] kp = (cfg_kp == 4'd0) ? NVU_CFO_KP_DEF : cfg_kp;
  wire [NVU_CFO_SHIFT_W-1:0] ki = (cfg_ki == 4'd0) ? NVU_CFO_KI_DEF : cfg_ki;

  reg [NVU_CFO_RECIP_W-1:0] recip_sym;
  reg [NVU_CFO_RECIP_W-1:0] recip_blk;
  reg [NVU_CFO_BLK_W-1:0] blk_len;
  reg [NVU_CFO_COARSE_W-1:0] coarse_len;
  reg wide_first;

  always @(*) begin
    case ({
      cfg_prf, cfg_code_len
    })
      2'b10: begin
        recip_sym  = NVU_CFO_RS_62;
        recip_blk  = NVU_CFO_RB_496;
        blk_len    = 4'd8;
        coarse_len = NVU_CFO_K_62;
        wide_first = 1'b1;
      end
      2'b00: begin
        recip_sym  = NVU_CFO_RS_124;
        recip_blk  = NVU_CFO_RB_496;
        blk_len    = 4'd4;
        coarse_len = NVU_CFO_K_124;
        wide_first = 1'b1;
      end
      2'b11: begin
        recip_sym  = NVU_CFO_RS_254;
        recip_blk  = NVU_CFO_RB_508;
        blk_len    = 4'd2;
        coarse_len = NVU_CFO_K_254;
        wide_first = 1'b0;
      end
      default: begin
        recip_sym  = NVU_CFO_RS_508;
        recip_blk  = NVU_CFO_RB_508;
        blk_len    = 4'd1;
        coarse_len = NVU_CFO_K_508;
        wide_first = 1'b0;
      end
    endcase

    // A short preamble leaves no room for the longer coarse sums
    if (cfg_psr < NVU_CFO_K_PSR_MIN) coarse_len = NVU_CFO_K_SHORT;
  end

  // ==========================================================================
  // Frame state
  // ==========================================================================
  reg [NVU_CFO_ST_W-1:0] state_q;
  reg [NVU_CFO_SETTLE_W-1:0] settle_q;
  reg ref_seen_q;

  wire loop_coarse_load;
  wire res_ref_load;
  wire rx_phase = (seq_phase >= NVU_PH_RX_HUNT) & (seq_phase <= NVU_PH_RX_END);
  wire active = (state_q != NVU_CFO_IDLE);
  wire go_idle = seq_abort | seq_rx_start | seq_frame_end | (active & ~rx_phase);
  wire frame_go = acq_detect & (seq_phase == NVU_PH_RX_HUNT) & ~go_idle;
  wire restart = sfd_restart & active & ~go_idle & ~frame_go;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q    <= NVU_CFO_IDLE;
      settle_q   <= {NVU_CFO_SETTLE_W{1'b0}};
      ref_seen_q <= 1'b0;
    end else if (go_idle) begin
      state_q    <= NVU_CFO_IDLE;
      ref_seen_q <= 1'b0;
    end else if (frame_go) begin
      state_q    <= hold ? NVU_CFO_TRACK : NVU_CFO_COARSE;
      ref_seen_q <= 1'b0;
    end else begin
      if (restart) ref_seen_q <= 1'b0;
      else if (res_ref_load) ref_seen_q <= 1'b1;
      case (state_q)
        NVU_CFO_COARSE: begin
          if (loop_coarse_load) begin
            state_q  <= NVU_CFO_SETTLE;
            settle_q <= SETTLE_LAST;
          end
        end
        NVU_CFO_SETTLE: begin
          if (settle_q == {NVU_CFO_SETTLE_W{1'b0}}) begin
            state_q <= NVU_CFO_TRACK;
          end else begin
            settle_q <= settle_q - 1'b1;
          end
        end
        default: state_q <= state_q;
      endcase
    end
  end

  // Slips wait from the coarse load for the accumulation reference
  wire slip_en = ((state_q == NVU_CFO_COARSE) & ~loop_coarse_load) | ref_seen_q;
  wire loop_track = cfo_coarse_done & ~hold;

  assign cfo_coarse_done = (state_q == NVU_CFO_TRACK);
  assign cfo_slip_lane   = {NVU_LANE_W{1'b0}};

  wire [NVU_NCO_W-1:0] loop_word_f;

  // A re-arm loads NCO_INIT two cycles after the frame end, before the host
  // takes its statistics, so the frame's word is kept here. F is kept, not W,
  // because W still carries the proportional kick of the last update.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfo_nco_end <= {NVU_NCO_W{1'b0}};
    end else if (seq_frame_end) begin
      cfo_nco_end <= loop_word_f;
    end
  end

  // ==========================================================================
  // Loop, drift and reports
  // ==========================================================================
  wire [NVU_CFO_VAL_W-1:0] drift_res;
  wire [NVU_CFO_VAL_W-1:0] res_ref_low;
  wire [NVU_CFO_VAL_W-1:0] res_ref_high;
  wire res_acc_over;
  wire [NVU_CFO_REP_W-1:0] res_rmarker;
  wire res_ref_take;
  wire res_mark_take;
  wire res_mark_skip;
  wire res_sts_clear;
  wire res_sts_take;
  wire [NVU_CFO_CNT_W:0] res_pre_count;
  wire [NVU_CFO_DRIFT_ST_W:0] res_pre_time;
  wire [NVU_CFO_DRIFT_SK_W:0] res_pre_slips;
  wire [NVU_CFO_CNT_W-1:0] res_sts_count;
  wire [NVU_CFO_CNT_W-1:0] time_last;
  wire [NVU_CFO_SLIP_CNT_W-1:0] slips_last;
  wire [NVU_CFO_PPM_W-1:0] loop_ppm;
  wire fit_take;
  wire fit_source;
  wire [NVU_CFO_ANG_W-1:0] fit_angle;
  wire [NVU_CFO_FIT_WT_W-1:0] fit_weight_h;
  wire [NVU_CFO_FIT_WT_W-1:0] fit_weight_g;
  wire fit_load;
  wire [NVU_NCO_W-1:0] fit_word;

  nvu_cfo_loop u_loop (
      .clk             (clk),
      .rst_n           (rst_n),
      .seq_rx_start    (seq_rx_start),
      .cfg_nco_init    (cfg_nco_init),
      .loop_flush      (go_idle | ~active),
      .loop_begin      (frame_go),
      .loop_restart    (restart),
      .loop_coarse     (state_q == NVU_CFO_COARSE),
      .loop_track      (loop_track),
      .loop_rs         (recip_sym),
      .loop_rb         (recip_blk),
      .loop_blk_len    (blk_len),
      .loop_coarse_len (coarse_len),
      .loop_wide       (wide_first),
      .loop_kp         (kp),
      .loop_ki         (ki),
      .sfd_proj_valid  (sfd_proj_valid),
      .sfd_proj_i      (sfd_proj_i),
      .sfd_proj_q      (sfd_proj_q),
      .sfd_proj_tpl    (sfd_proj_tpl),
      .sts_part_valid  (sts_part_valid),
      .sts_part_i      (sts_part_i),
      .sts_part_q      (sts_part_q),
      .dem_phase_valid (dem_phase_valid),
      .dem_phase_err   (dem_phase_err),
      .cfo_nco_word    (cfo_nco_word),
      .cfo_nco_load    (cfo_nco_load),
      .loop_coarse_load(loop_coarse_load),
      .loop_word_f     (loop_word_f),
      .fit_take        (fit_take),
      .fit_source      (fit_source),
      .fit_angle       (fit_angle),
      .fit_weight_h    (fit_weight_h),
      .fit_weight_g    (fit_weight_g),
      .fit_load        (fit_load),
      .fit_word        (fit_word)
  );

  nvu_cfo_drift u_drift (
      .clk           (clk),
      .rst_n         (rst_n),
      .seq_frame_end (seq_frame_end),
      .drift_begin   (frame_go),
      .drift_active  (active & ~go_idle),
      .drift_restart (restart),
      .drift_slip_en (slip_en),
      .drift_scale   (scale),
      .drift_ref_load(res_ref_load),
      .drift_ref_low (res_ref_low),
      .drift_ref_high(res_ref_high),
      .loop_word_f   (loop_word_f),
      .cfo_slip      (cfo_slip),
      .cfo_slip_dir  (cfo_slip_dir),
      .cfo_slip_cnt  (cfo_slip_cnt),
      .cfo_ppm       (loop_ppm),
      .drift_rate    (cfo_rate),
      .drift_res     (drift_res)
  );

  nvu_cfo_res u_res (
      .clk             (clk),
      .rst_n           (rst_n),
      .res_begin       (frame_go),
      .res_active      (active & ~go_idle),
      .res_restart     (restart),
      .drift_res       (drift_res),
      .rfe_dly_cyc     (rfe_dly_cyc),
      .sfd_acc_start   (sfd_acc_start),
      .sfd_acc_time    (sfd_acc_time),
      .sfd_acc_on      (sfd_acc_on),
      .sfd_acc_sym     (sfd_acc_sym),
      .sfd_acc_neg     (sfd_acc_neg),
      .sfd_acc_zero    (sfd_acc_zero),
      .sfd_acc_wt      (sfd_acc_wt),
      .sfd_commit      (sfd_commit),
      .sfd_confirm     (sfd_confirm),
      .sfd_rmarker     (sfd_rmarker),
      .sfd_rmarker_skip(sfd_rmarker_skip),
      .cfg_sts_segs    (cfg_sts_segs),
      .time_last       (time_last),
      .slips_last      (slips_last),
      .res_ref_load    (res_ref_load),
      .res_ref_low     (res_ref_low),
      .res_ref_high    (res_ref_high),
      .cfo_res_rmarker (res_rmarker),
      .cfo_res_mean    (cfo_res_mean),
      .cfo_res_span    (cfo_res_span),
      .cfo_res_sts     (cfo_res_sts),
      .cfo_span_sts    (cfo_span_sts),
      .cfo_res_tpl     (cfo_res_tpl),
      .cfo_res_valid   (cfo_res_valid),
      .cfo_res_live    (cfo_res_live),
      .res_acc_over    (res_acc_over),
      .res_ref_take    (res_ref_take),
      .res_mark_take   (res_mark_take),
      .res_mark_skip   (res_mark_skip),
      .res_sts_clear   (res_sts_clear),
      .res_sts_take    (res_sts_take),
      .res_pre_count   (res_pre_count),
      .res_pre_time    (res_pre_time),
      .res_pre_slips   (res_pre_slips),
      .res_sts_count   (res_sts_count)
  );

  wire [NVU_CFO_DRIFT_ST_W-1:0] time_sts_sum;
  wire [NVU_CFO_DRIFT_SK_W-1:0] time_sts_slips;
  wire [NVU_CFO_CNT_W-1:0] time_mark;
  wire [NVU_CFO_SLIP_CNT_W-1:0] time_mark_slips;
  wire time_mark_seen;

  nvu_cfo_time u_time (
      .clk            (clk),
      .rst_n          (rst_n),
      .time_begin     (frame_go),
      .time_restart   (restart),
      .cfo_slip       (cfo_slip),
      .cfo_slip_dir   (cfo_slip_dir),
      .res_ref_take   (res_ref_take),
      .res_mark_take  (res_mark_take),
      .res_mark_skip  (res_mark_skip),
      .res_sts_clear  (res_sts_clear),
      .res_sts_take   (res_sts_take),
      .time_last      (time_last),
      .slips_last     (slips_last),
      .time_sts_sum   (time_sts_sum),
      .time_sts_slips (time_sts_slips),
      .time_mark      (time_mark),
      .time_mark_slips(time_mark_slips),
      .time_mark_seen (time_mark_seen)
  );

  // ==========================================================================
  // Least-squares offset
  // ==========================================================================
  wire fit_done;
  wire fit_valid;
  wire [NVU_CFO_PPM_W-1:0] fit_ppm;
  reg fit_used_q;
  reg [NVU_CFO_PPM_W-1:0] fit_ppm_end_q;

  nvu_cfo_fit u_fit (
      .clk          (clk),
      .rst_n        (rst_n),
      .fit_begin    (frame_go),
      .fit_active   (active & ~go_idle),
      .fit_flush    (go_idle | ~active | restart),
      .fit_close    (res_acc_over),
      .fit_wait     (cfg_sts_segs != {NVU_STSSEG_W{1'b0}}),
      .cfo_res_valid(cfo_res_valid),
      .fit_scale    (scale),
      .cfo_nco_word (cfo_nco_word),
      .cfo_nco_load (cfo_nco_load),
      .fit_take     (fit_take),
      .fit_source   (fit_source),
      .fit_angle    (fit_angle),
      .fit_weight_h (fit_weight_h),
      .fit_weight_g (fit_weight_g),
      .fit_done     (fit_done),
      .fit_valid    (fit_valid),
      .fit_ppm      (fit_ppm),
      .fit_load     (fit_load),
      .fit_word     (fit_word)
  );

  // A frame without a slope keeps the figure of the loop word
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fit_used_q    <= 1'b0;
      fit_ppm_end_q <= {NVU_CFO_PPM_W{1'b0}};
    end else if (seq_frame_end) begin
      fit_used_q    <= fit_done & fit_valid;
      fit_ppm_end_q <= fit_ppm;
    end
  end

  assign cfo_ppm = fit_used_q ? fit_ppm_end_q : loop_ppm;

  nvu_cfo_term u_term (
      .clk            (clk),
      .rst_n          (rst_n),
      .term_begin     (frame_go | restart),
      .term_flush     (go_idle | ~active),
      .fit_done       (fit_done),
      .fit_valid      (fit_valid),
      .fit_ppm        (fit_ppm),
      .res_rmarker    (res_rmarker),
      .res_mean       (cfo_res_mean),
      .res_sts        (cfo_res_sts),
      .res_pre_count  (res_pre_count),
      .res_sts_count  (res_sts_count),
      .time_pre_sum   (res_pre_time),
      .time_pre_slips (res_pre_slips),
      .time_sts_sum   (time_sts_sum),
      .time_sts_slips (time_sts_slips),
      .time_mark      (time_mark),
      .time_mark_slips(time_mark_slips),
      .time_mark_seen (time_mark_seen),
      .cfo_drift_rx   (cfo_drift_rx),
      .cfo_drift_sts  (cfo_drift_sts),
      .cfo_drift_valid(cfo_drift_valid)
  );

endmodule
