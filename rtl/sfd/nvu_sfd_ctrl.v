// ============================================================================
// nvu_sfd_ctrl.v : SFD control, CIR commands and frame timing
// ============================================================================
module nvu_sfd_ctrl (
    clk,
    rst_n,
    seq_phase,
    seq_abort,
    acq_detect,
    acq_peak_time,
    seek_lead,
    cfg_prf,
    cfg_code_len,
    cfg_sfd_len,
    cfg_cir_peak,
    cfg_sfd,
    cfg_det,
    host_sfd_tbl,
    rfe_cyc,
    rfe_dly_cyc,
    slip_evt,
    slip_dir,
    slip_prev,
    slip_prev_time,
    slip_prev_dir,
    hold_valid,
    hold_time,
    hold_dir,
    next_start,
    next_skip,
    next_idx,
    win_gap,
    first_evt,
    dec_valid,
    dec_sym,
    dec_tpl,
    dec_cnt,
    dec_depart,
    dec_tern,
    dec_soft,
    dec_y,
    dec_ysum,
    dec_energy,
    pick_y,
    pick_idx,
    pre_y,
    check_pass,
    check_restart,
    check_abandon,
    det_begin,
    det_clear,
    det_syms,
    det_factor,
    det_spread_l2,
    shift_go,
    rec_begin,
    win_clear,
    proj_clear,
    seek_go,
    seek_peak,
    sym_len,
    sfd_long,
    sfd_tbl,
    thr_end,
    thr_tern,
    tpl_frozen,
    hist_clear,
    hist_shift,
    soft_wt,
    soft_last,
    soft_scale,
    acc_sym,
    sfd_active,
    sfd_follow,
    acc_live,
    acc_void,
    cmd_freeze,
    cmd_resume,
    cmd_sym,
    commit_sym,
    sfd_acc_start,
    sfd_acc_time,
    sfd_commit,
    sfd_confirm,
    sfd_cancel,
    sfd_rmarker,
    sfd_rmarker_skip
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_regs.vh"
  `include "nvu_sfd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer HIST = NVU_SFD_MAX - 1;
  localparam [NVU_CYC_W-1:0] ACC_LEAD = NVU_SFD_ACC_LEAD[NVU_CYC_W-1:0];
  localparam [NVU_SFD_IDX_W-1:0] RM_AHEAD = 2;
  localparam [NVU_CYC_W-1:0] BEHIND = -3;
  localparam [NVU_SMPT_W-1:0] SLIP_GUARD = 2;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;
  input wire [NVU_PHASE_W-1:0] seq_phase;
  input wire seq_abort;
  input wire acq_detect;
  // Peak time is at sample resolution
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [NVU_TIME_W-1:0] acq_peak_time;
  input signed [NVU_SFD_TAP_AW:0] seek_lead;
  wire signed [NVU_SFD_TAP_AW:0] seek_lead;
  /* verilator lint_on UNUSEDSIGNAL */

  input wire cfg_prf;
  input wire cfg_code_len;
  input wire cfg_sfd_len;
  input wire [NVU_TAP_W-1:0] cfg_cir_peak;
  input wire [NVU_APB_DW-1:0] cfg_sfd;
  input wire [NVU_APB_DW-1:0] cfg_det;
  input wire [NVU_SFD_TBL_W-1:0] host_sfd_tbl;
  input wire [NVU_CYC_W-1:0] rfe_cyc;
  input wire [NVU_CYC_W-1:0] rfe_dly_cyc;

  input wire slip_evt;
  input wire slip_dir;
  input wire slip_prev;
  input wire [NVU_SMPT_W-1:0] slip_prev_time;
  input wire slip_prev_dir;
  input wire hold_valid;
  input wire [NVU_SMPT_W-1:0] hold_time;
  input wire hold_dir;
  input wire [NVU_SMPT_W-1:0] next_start;
  input wire next_skip;
  input wire [NVU_SFD_IDX_W-1:0] next_idx;
  input wire win_gap;

  input wire first_evt;
  input wire dec_valid;
  input wire [NVU_SFD_IDX_W-1:0] dec_sym;
  input wire dec_tpl;
  input wire [NVU_SFD_CNT_W-1:0] dec_cnt;
  input wire dec_depart;
  input wire [NVU_PULSE_W-1:0] dec_tern;
  input wire dec_soft;
  input signed [NVU_SFD_NP_W-1:0] dec_y;
  wire signed [NVU_SFD_NP_W-1:0] dec_y;
  input signed [NVU_SFD_YSUM_W-1:0] dec_ysum;
  wire signed [NVU_SFD_YSUM_W-1:0] dec_ysum;
  input wire [NVU_SFD_E_W-1:0] dec_energy;
  input signed [NVU_SFD_NP_W-1:0] pick_y;
  wire signed [NVU_SFD_NP_W-1:0] pick_y;
  output reg [3:0] pick_idx;
  input signed [NVU_SFD_NP_W-1:0] pre_y;
  wire signed [NVU_SFD_NP_W-1:0] pre_y;

  // Detection check
  input wire check_pass;
  input wire check_restart;
  input wire check_abandon;
  output wire det_begin;
  output wire det_clear;
  output reg [NVU_SFD_CNT_W-1:0] det_syms;
  output reg [7:0] det_factor;
  output reg det_spread_l2;
  output reg shift_go;
  output wire rec_begin;

  output wire win_clear;
  output wire proj_clear;
  output reg seek_go;
  output reg [NVU_SMPT_W-1:0] seek_peak;
  output reg [NVU_SFD_N_W-1:0] sym_len;
  output reg sfd_long;
  output reg [NVU_SFD_TBL_W-1:0] sfd_tbl;
  output reg [7:0] thr_end;
  output reg [7:0] thr_tern;
  output reg tpl_frozen;
  output wire hist_clear;
  output wire hist_shift;
  output reg [NVU_SFD_WT_W*NVU_SFD_SOFT_HIST-1:0] soft_wt;
  output reg [NVU_SFD_WT_W-1:0] soft_last;
  output reg [NVU_SFD_SCALE_W-1:0] soft_scale;
  output reg [NVU_SFD_IDX_W-1:0] acc_sym;
  output wire sfd_active;
  output wire sfd_follow;
  output wire acc_live;
  output wire acc_void;
  output reg cmd_freeze;
  output reg cmd_resume;
  output reg [NVU_SFD_IDX_W-1:0] cmd_sym;
  output wire [NVU_SFD_IDX_W-1:0] commit_sym;

  output reg sfd_acc_start;
  output reg [NVU_SMPT_W-1:0] sfd_acc_time;
  output reg sfd_commit;
  output reg sfd_confirm;
  output reg sfd_cancel;
  output reg [NVU_TIME_W-1:0] sfd_rmarker;
  output reg sfd_rmarker_skip;

  integer k;

  // Balanced population count
  function automatic [4:0] ones16;
    input [15:0] bits;
    reg [15:0] pairs;
    reg [11:0] quads;
    reg [7:0] octs;
    integer i;
    begin
      for (i = 0; i < 8; i = i + 1) pairs[2*i+:2] = {1'b0, bits[2*i]} + {1'b0, bits[2*i+1]};
      for (i = 0; i < 4; i = i + 1) quads[3*i+:3] = {1'b0, pairs[4*i+:2]} + {1'b0, pairs[4*i+2+:2]};
      for (i = 0; i < 2; i = i + 1) octs[4*i+:4] = {1'b0, quads[6*i+:3]} + {1'b0, quads[6*i+3+:3]};
      ones16 = {1'b0, octs[3:0]} + {1'b0, octs[7:4]};
    end
  endfunction

  // ==========================================================================
  // State and exits
  // ==========================================================================
  reg [NVU_SFD_ST_W-1:0] st_q;
  reg acc_open_q;
  reg acc_started_q;

  wire st_idle = (st_q == NVU_SFD_ST_IDLE);
  wire st_track = (st_q == NVU_SFD_ST_TRACK);
  wire st_sfd = (st_q == NVU_SFD_ST_SFD);
  wire st_commit = (st_q == NVU_SFD_ST_COMMIT);
  wire st_follow = st_track | st_sfd | st_commit;
  wire leave = check_restart | check_abandon;

  wire rx_phase = (seq_phase >= NVU_PH_RX_HUNT) && (seq_phase <= NVU_PH_RX_END);
  wire start = st_idle & acq_detect & (seq_phase == NVU_PH_RX_HUNT) & ~seq_abort;
  wire phase_exit = ~st_idle & ~rx_phase & ~seq_abort;
  wire gap_exit = st_follow & win_gap & ~seq_abort & rx_phase;
  wire drop = phase_exit | gap_exit;

  assign sfd_active = ~st_idle;
  assign sfd_follow = st_follow;
  assign acc_live   = acc_started_q;
  assign det_begin  = start;
  assign det_clear  = drop | seq_abort;

  // ==========================================================================
  // Configuration taken at detection
  // ==========================================================================
  wire [7:0] end_field = cfg_sfd[NVU_SFD_END_LSB+:NVU_SFD_END_W];
  wire [7:0] tern_field = cfg_sfd[NVU_SFD_TERN_LSB+:NVU_SFD_TERN_W];
  wire [3:0] arm_field = cfg_sfd[NVU_SFD_ARM_LSB+:NVU_SFD_ARM_W];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NVU_APB_DW-1:0] cfg_sfd_unused = cfg_sfd;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [3:0] errs_q;
  reg [7:0] soft_q;
  reg [3:0] arm_q;
  reg [NVU_TAP_W-1:0] peak_tap_q;

  wire [7:0] syms_field = cfg_det[NVU_DET_SYMS_LSB+:NVU_DET_SYMS_W];
  wire [7:0] factor_field = cfg_det[NVU_DET_FACTOR_LSB+:NVU_DET_FACTOR_W];
  wire [7:0] syms_eff = (syms_field == 8'd0) ? NVU_SFD_DET_SYMS_DEF :
                        (syms_field < NVU_SFD_DET_SYMS_MIN) ? NVU_SFD_DET_SYMS_MIN : syms_field;
  localparam [7:0] SYMS_CAP = NVU_SFD_TPL_MAX[7:0];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NVU_APB_DW-1:0] cfg_det_unused = cfg_det;
  wire [7:0] syms_cut = (syms_eff > SYMS_CAP) ? SYMS_CAP : syms_eff;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_len       <= NVU_SFD_N_L4_SHORT;
      sfd_long      <= 1'b0;
      sfd_tbl       <= {NVU_SFD_TBL_W{1'b0}};
      thr_end       <= NVU_SFD_END_DEF;
      thr_tern      <= NVU_SFD_TERN_DEF;
      errs_q        <= 4'd0;
      soft_q        <= 8'd0;
      arm_q         <= NVU_SFD_ARM_DEF;
      peak_tap_q    <= {NVU_TAP_W{1'b0}};
      det_syms      <= NVU_SFD_DET_SYMS_DEF[NVU_SFD_CNT_W-1:0];
      det_factor    <= NVU_SFD_DET_FACTOR_DEF;
      det_spread_l2 <= 1'b0;
    end else if (start) begin
      case ({
        cfg_prf, cfg_code_len
      })
        2'b00:   sym_len <= NVU_SFD_N_L4_SHORT;
        2'b01:   sym_len <= NVU_SFD_N_L4_LONG;
        2'b10:   sym_len <= NVU_SFD_N_L2_SHORT;
        default: sym_len <= NVU_SFD_N_L2_LONG;
      endcase
      sfd_long      <= cfg_sfd_len;
      sfd_tbl       <= host_sfd_tbl;
      thr_end       <= (end_field == 8'd0) ? NVU_SFD_END_DEF : end_field;
      thr_tern      <= (tern_field == 8'd0) ? NVU_SFD_TERN_DEF : tern_field;
      errs_q        <= cfg_sfd[NVU_SFD_ERRS_LSB+:NVU_SFD_ERRS_W];
      soft_q        <= cfg_sfd[NVU_SFD_SOFT_LSB+:NVU_SFD_SOFT_W];
      arm_q         <= (arm_field == 4'd0) ? NVU_SFD_ARM_DEF : arm_field;
      peak_tap_q    <= cfg_cir_peak;
      det_syms      <= syms_cut[NVU_SFD_CNT_W-1:0];
      det_factor    <= (factor_field == 8'd0) ? NVU_SFD_DET_FACTOR_DEF : factor_field;
      det_spread_l2 <= cfg_prf;
    end
  end

  wire [NVU_SMPT_W-1:0] lead_ext = {
    {(NVU_SMPT_W - NVU_SFD_TAP_AW - 1) {seek_lead[NVU_SFD_TAP_AW]}}, seek_lead
  };

  // The search starts one cycle late so that it sees the new symbol length
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seek_go   <= 1'b0;
      seek_peak <= {NVU_SMPT_W{1'b0}};
    end else begin
      seek_go <= start;
      if (start) seek_peak <= acq_peak_time[NVU_TIME_W-1:NVU_SUB_W] + lead_ext;
    end
  end

  // ==========================================================================
  // SFD table views
  // ==========================================================================
  // Element j normalized (2'b10 acts as zero), the expected decision at
  // history position i when symbol S-2 is the newest, and the first element
  // that is not +1.
  reg [NVU_PULSE_W-1:0] elem[0:NVU_SFD_MAX-1];
  reg [NVU_PULSE_W-1:0] expect_pos[0:HIST-1];
  reg [HIST-1:0] expect_mask;
  reg [3:0] first_neg;
  reg first_found;
  reg [3:0] conf_j;
  reg conf_found;
  wire [3:0] commit_j = sfd_long ? 4'd14 : 4'd6;
  wire [3:0] last_j = sfd_long ? 4'd15 : 4'd7;

  always @(*) begin
    for (k = 0; k < NVU_SFD_MAX; k = k + 1) begin
      elem[k] = (sfd_tbl[2*k+:2] == 2'b10) ? NVU_TERN_ZERO : sfd_tbl[2*k+:2];
    end
    for (k = 0; k < HIST; k = k + 1) begin
      expect_mask[k] = (k <= commit_j);
      expect_pos[k]  = elem[commit_j-k[3:0]];
    end
    first_neg   = 4'd0;
    first_found = 1'b0;
    for (k = HIST - 1; k >= 0; k = k - 1) begin
      if ((k <= commit_j) && (elem[k] != NVU_TERN_POS)) begin
        first_neg   = k[3:0];
        first_found = 1'b1;
      end
    end
    conf_j     = 4'd0;
    conf_found = 1'b0;
    for (k = 0; k < NVU_SFD_MAX; k = k + 1) begin
      if ((k <= last_j) && (elem[k] != NVU_TERN_ZERO)) begin
        conf_j     = k[3:0];
        conf_found = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Soft commit weights
  // ==========================================================================
  // History entry k holds the symbol that meets element commit_j-1-k. Entries
  // past the first element take no part.
  function automatic [NVU_SFD_WT_W-1:0] soft_kind;
    input [NVU_PULSE_W-1:0] element;
    begin
      case (element)
        NVU_TERN_POS: soft_kind = NVU_SFD_WT_POS;
        NVU_TERN_NEG: soft_kind = NVU_SFD_WT_NEG;
        default:      soft_kind = NVU_SFD_WT_ABS;
      endcase
    end
  endfunction

  wire soft_on = (soft_q != 8'd0);
  reg [NVU_SFD_MAX-1:0] nonzero;
  // At most 15 elements precede the last one
  /* verilator lint_off UNUSEDSIGNAL */
  wire [4:0] nonzero_cnt = ones16(nonzero);
  /* verilator lint_on UNUSEDSIGNAL */

  reg [NVU_SFD_WT_W*NVU_SFD_SOFT_HIST-1:0] soft_wt_next;

  always @(*) begin
    for (k = 0; k < NVU_SFD_MAX; k = k + 1) begin
      nonzero[k] = (k <= commit_j) && (elem[k] != NVU_TERN_ZERO);
    end
    for (k = 0; k < NVU_SFD_SOFT_HIST; k = k + 1) begin
      soft_wt_next[NVU_SFD_WT_W*k+:NVU_SFD_WT_W] = (k < commit_j) ?
          soft_kind(elem[commit_j-4'd1-k[3:0]]) : NVU_SFD_WT_NONE;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      soft_wt    <= {(NVU_SFD_WT_W * NVU_SFD_SOFT_HIST) {1'b0}};
      soft_last  <= NVU_SFD_WT_NONE;
      soft_scale <= {NVU_SFD_SCALE_W{1'b0}};
    end else begin
      soft_wt    <= soft_wt_next;
      soft_last  <= soft_kind(elem[commit_j]);
      soft_scale <= soft_q * nonzero_cnt[3:0];
    end
  end

  // ==========================================================================
  // Symbol decisions
  // ==========================================================================
  reg [NVU_PULSE_W*HIST-1:0] hist_q;
  reg [3:0] j_q;
  reg [NVU_SFD_IDX_W-1:0] commit_sym_q;

  assign commit_sym = commit_sym_q;

  wire [NVU_PULSE_W*HIST-1:0] hist_next = {hist_q[NVU_PULSE_W*(HIST-1)-1:0], dec_tern};

  // The oldest entry only feeds the shift
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NVU_PULSE_W-1:0] hist_oldest = hist_q[NVU_PULSE_W*HIST-1-:NVU_PULSE_W];
  /* verilator lint_on UNUSEDSIGNAL */
  reg [NVU_SFD_MAX-1:0] miss;
  wire [4:0] mismatches = ones16(miss);

  always @(*) begin
    miss = {NVU_SFD_MAX{1'b0}};
    for (k = 0; k < HIST; k = k + 1) begin
      miss[k] = expect_mask[k] && (hist_next[NVU_PULSE_W*k+:NVU_PULSE_W] != expect_pos[k]);
    end
  end

  reg chk_ok_q;
  reg [4:0] decs_q;
  reg c4_q;
  reg c5_q;

  wire armed = chk_ok_q & dec_tpl & (dec_cnt >= {3'd0, arm_q}) & acc_started_q & ~tpl_frozen;
  wire depart_evt = dec_valid & st_track & armed & dec_depart & first_found;
  wire in_sfd = dec_valid & (st_sfd | depart_evt);
  wire [3:0] j_cur = depart_evt ? first_neg : j_q;
  wire hist_full = (decs_q >= {1'b0, commit_j});

  // The table is matched against the newest decisions on every symbol, not
  // only S-2 symbols after a preamble end, so a false preamble end that is
  // still open when the SFD arrives does not hide it.
  // The soft sums hold coarse-estimate windows until S template projections
  // have been decided, S-1 for the commit and one for the early alignment.
  // Their values do not scale with E, so they are kept out.
  reg [4:0] tpl_decs_q;
  wire [4:0] tpl_decs = tpl_decs_q + {4'd0, dec_tpl};
  wire soft_ready = (tpl_decs > {1'b0, commit_j} + 5'd1);
  wire match = soft_on ? (dec_soft & soft_ready) : (mismatches <= {1'b0, errs_q});
  wire commit_pass = dec_valid & (st_track | st_sfd) & chk_ok_q & acc_started_q & first_found &
                     hist_full & match;
  wire commit_fail = in_sfd & (j_cur == commit_j) & ~commit_pass;
  wire verdict = dec_valid & st_commit;

  // ==========================================================================
  // Confirm guard
  // ==========================================================================
  // The confirm symbol carries the last nonzero element. When the table ends
  // in 0 it is a commit symbol, conf_back symbols before symbol c, so its soft
  // value and decision are kept at the commit, as is the soft value of the
  // preamble symbol before the SFD.
  localparam integer GUARD_W = NVU_SFD_YSUM_W + 10;
  localparam integer CONF_W = NVU_SFD_NP_W + 10;
  localparam [NVU_SFD_GAP_W-1:0] ALIGN_GAP = NVU_SFD_ALIGN_GAP[NVU_SFD_GAP_W-1:0];
  localparam [7:0] CONF_FRAC = NVU_SFD_CONF_FRAC[7:0];
  localparam [7:0] PRE_FRAC = NVU_SFD_PRE_FRAC[7:0];

  wire conf_last = (conf_j == last_j);
  wire [3:0] conf_back = commit_j - conf_j;
  wire [NVU_PULSE_W-1:0] conf_elem = elem[conf_j];
  wire [3:0] conf_pos = conf_last ? 4'd0 : conf_back;

  reg signed [NVU_SFD_YSUM_W-1:0] ysum_prev_q;
  reg signed [NVU_SFD_YSUM_W-1:0] ysum_early_q;
  reg signed [NVU_SFD_YSUM_W-1:0] ysum_commit_q;
  reg [NVU_SFD_E_W-1:0] energy_commit_q;
  reg signed [NVU_SFD_NP_W-1:0] conf_y_q;
  reg signed [NVU_SFD_NP_W-1:0] pre_y_q;
  reg pre_ok_q;
  reg [NVU_PULSE_W-1:0] conf_dec_q;
  reg early_ok_q;
  reg signed [GUARD_W-1:0] late_thr_q;
  reg signed [CONF_W-1:0] conf_thr_q;
  reg signed [CONF_W-1:0] conf_neg_thr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_idx <= 4'd0;
    end else begin
      pick_idx <= conf_back - 4'd1;
    end
  end

  localparam integer SC_PAD = GUARD_W - NVU_SFD_YSUM_W - 8;
  localparam integer GAP_PAD = GUARD_W - NVU_SFD_E_W - NVU_SFD_GAP_W;

  wire [GUARD_W-1:0] gap_prod = ALIGN_GAP * {{GAP_PAD{1'b0}}, energy_commit_q};
  wire signed [GUARD_W-1:0] gap_e = $signed(gap_prod);
  wire signed [GUARD_W-1:0] commit_sc = {
    {SC_PAD{ysum_commit_q[NVU_SFD_YSUM_W-1]}}, ysum_commit_q, 8'd0
  };
  wire signed [GUARD_W-1:0] early_sc = {
    {SC_PAD{ysum_early_q[NVU_SFD_YSUM_W-1]}}, ysum_early_q, 8'd0
  };
  wire signed [GUARD_W-1:0] late_sc = {{SC_PAD{dec_ysum[NVU_SFD_YSUM_W-1]}}, dec_ysum, 8'd0};

  wire signed [CONF_W-1:0] conf_prod = $signed(
      {1'b0, CONF_FRAC * {{(CONF_W - NVU_SFD_E_W - 1) {1'b0}}, energy_commit_q}}
  );
  wire signed [CONF_W-1:0] pre_prod = $signed(
      {1'b0, PRE_FRAC * {{(CONF_W - NVU_SFD_E_W - 1) {1'b0}}, energy_commit_q}}
  );
  wire signed [CONF_W-1:0] pre_y_ext = {
    {(CONF_W - NVU_SFD_NP_W - 8) {pre_y_q[NVU_SFD_NP_W-1]}}, pre_y_q, 8'd0
  };
  wire signed [NVU_SFD_NP_W-1:0] conf_y = conf_last ? dec_y : conf_y_q;
  wire signed [CONF_W-1:0] conf_y_ext = {
    {(CONF_W - NVU_SFD_NP_W - 8) {conf_y[NVU_SFD_NP_W-1]}}, conf_y, 8'd0
  };
  wire conf_strong = (conf_elem == NVU_TERN_NEG) ? (conf_y_ext <= conf_neg_thr_q) :
                                                   (conf_y_ext >= conf_thr_q);
  wire late_ok = (late_sc <= late_thr_q);
  wire [NVU_PULSE_W-1:0] conf_dec = conf_last ? dec_tern : conf_dec_q;
  wire guard_ok = soft_on ? (conf_strong & pre_ok_q & early_ok_q & late_ok) : (conf_dec == conf_elem);
  wire last_quiet = conf_last | (dec_tern == NVU_TERN_ZERO);
  wire verdict_ok = verdict & conf_found & guard_ok & last_quiet;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ysum_prev_q     <= {NVU_SFD_YSUM_W{1'b0}};
      ysum_early_q    <= {NVU_SFD_YSUM_W{1'b0}};
      ysum_commit_q   <= {NVU_SFD_YSUM_W{1'b0}};
      energy_commit_q <= {NVU_SFD_E_W{1'b0}};
      conf_y_q        <= {NVU_SFD_NP_W{1'b0}};
      pre_y_q         <= {NVU_SFD_NP_W{1'b0}};
      pre_ok_q        <= 1'b0;
      conf_dec_q      <= NVU_TERN_ZERO;
      early_ok_q      <= 1'b0;
      late_thr_q      <= {GUARD_W{1'b0}};
      conf_thr_q      <= {CONF_W{1'b0}};
      conf_neg_thr_q  <= {CONF_W{1'b0}};
    end else begin
      if (dec_valid) ysum_prev_q <= dec_ysum;
      if (commit_pass) begin
        ysum_early_q    <= ysum_prev_q;
        ysum_commit_q   <= dec_ysum;
        energy_commit_q <= dec_energy;
        conf_y_q        <= (conf_back == 4'd0) ? dec_y : pick_y;
        pre_y_q         <= pre_y;
        conf_dec_q      <= hist_next[NVU_PULSE_W*conf_pos+:NVU_PULSE_W];
      end

      // Thresholds, in the cycle after the commit
      if (c4_q) begin
        early_ok_q <= (commit_sc - early_sc >= gap_e);
        late_thr_q <= commit_sc - gap_e;
        conf_thr_q <= conf_prod;
        pre_ok_q <= (pre_y_ext >= pre_prod);
        conf_neg_thr_q <= -conf_prod;
      end
    end
  end

  // ==========================================================================
  // CIR start search
  // ==========================================================================
  reg srch_q;
  reg [NVU_SMPT_W-1:0] acc_cand_q;
  reg [NVU_SFD_IDX_W-1:0] acc_idx_q;
  reg signed [2:0] srch_adj_q;

  wire [NVU_SMPT_W-1:0] sym_len_ext = {{(NVU_SMPT_W - NVU_SFD_N_W) {1'b0}}, sym_len};
  wire [NVU_SMPT_W-1:0] peak_tap_ext = {{(NVU_SMPT_W - NVU_TAP_W) {1'b0}}, peak_tap_q};
  reg last_v_q;
  reg [NVU_SMPT_W-1:0] last_q;

  // The CIR sees the delayed stream, so a candidate may also lie behind the
  // undelayed one. It is then taken only when it follows every slip received,
  // because such a slip is already in the window grid and nvu_cir ignores it.
  wire [NVU_CYC_W-1:0] acc_cand_cyc = acc_cand_q[NVU_SMPT_W-1:NVU_LANE_W];
  wire [NVU_CYC_W-1:0] acc_lead = acc_cand_cyc - rfe_cyc;
  wire [NVU_CYC_W-1:0] dly_lead = acc_cand_cyc - rfe_dly_cyc;
  wire [NVU_SMPT_W-1:0] slip_lead = acc_cand_q - last_q;
  wire dly_ahead = ~dly_lead[NVU_CYC_W-1] & (dly_lead >= ACC_LEAD);
  wire rfe_ahead = ~acc_lead[NVU_CYC_W-1] & (acc_lead >= ACC_LEAD);
  wire rfe_behind = acc_lead[NVU_CYC_W-1] & (acc_lead <= BEHIND);
  wire slips_before = ~slip_prev & (~last_v_q | (~slip_lead[NVU_SMPT_W-1] & (slip_lead != 0)));
  wire acc_ok = srch_q & dly_ahead & (rfe_ahead | (rfe_behind & slips_before));
  assign acc_void = acc_ok & rfe_ahead;
  wire signed [2:0] slip_step = ~slip_evt ? 3'sd0 : (slip_dir == NVU_SLIP_SKIP) ? -3'sd1 : 3'sd1;
  wire signed [2:0] hold_step = ~hold_valid ? 3'sd0 : (hold_dir == NVU_SLIP_SKIP) ? -3'sd1 : 3'sd1;
  wire [NVU_SMPT_W-1:0] srch_adj_ext = {{(NVU_SMPT_W - 3) {srch_adj_q[2]}}, srch_adj_q};
  wire srch_go = first_evt & st_follow & ~acc_started_q & ~srch_q & ~drop & ~seq_abort & ~leave;

  // Latest slip of the frame, with the search guard added
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_v_q <= 1'b0;
      last_q   <= {NVU_SMPT_W{1'b0}};
    end else if (start || seq_abort) begin
      last_v_q <= 1'b0;
    end else if (slip_prev) begin
      last_v_q <= 1'b1;
      last_q   <= slip_prev_time + SLIP_GUARD;
    end
  end

  // ==========================================================================
  // RMARKER
  // ==========================================================================
  reg [NVU_SMPT_W-1:0] rm_base_q;
  reg rm_base_skip_q;
  reg pend_v_q;
  reg [NVU_SMPT_W-1:0] pend_t_q;
  reg pend_d_q;

  wire [NVU_SFD_IDX_W-1:0] rm_ahead = commit_sym_q + RM_AHEAD - next_idx;
  wire [NVU_SMPT_W-1:0] rm_base = next_start + NVU_SFD_PRE + ((rm_ahead == 1) ? sym_len_ext : {NVU_SMPT_W{1'b0}});

  // A slip moves the RMARKER when it lies at or before it
  function automatic signed [2:0] slip_move;
    input valid;
    input [NVU_SMPT_W-1:0] time_at;
    input dir;
    input [NVU_SMPT_W-1:0] marker;
    reg [NVU_SMPT_W-1:0] lead;
    begin
      lead = marker - time_at;
      if (!valid || lead[NVU_SMPT_W-1]) slip_move = 3'sd0;
      else if (dir == NVU_SLIP_SKIP) slip_move = -3'sd1;
      else slip_move = 3'sd1;
    end
  endfunction

  wire signed [2:0] rm_adj = slip_move(
      pend_v_q, pend_t_q, pend_d_q, rm_base_q
  ) + slip_move(
      slip_prev, slip_prev_time, slip_prev_dir, rm_base_q
  );
  wire [NVU_SMPT_W-1:0] rm_adj_ext = {{(NVU_SMPT_W - 3) {rm_adj[2]}}, rm_adj};
  wire signed [2:0] rm_track = slip_move(
      slip_prev, slip_prev_time, slip_prev_dir, sfd_rmarker[NVU_TIME_W-1:NVU_SUB_W]
  );
  wire [NVU_SMPT_W-1:0] rm_track_ext = {{(NVU_SMPT_W - 3) {rm_track[2]}}, rm_track};

  // A SKIP at the marker's own sample, which then lies one after sfd_rmarker
  function automatic own_skip;
    input valid;
    input [NVU_SMPT_W-1:0] time_at;
    input dir;
    input [NVU_SMPT_W-1:0] marker;
    begin
      own_skip = valid & (dir == NVU_SLIP_SKIP) & (time_at == marker);
    end
  endfunction

  wire rm_skip = rm_base_skip_q | own_skip(
      pend_v_q, pend_t_q, pend_d_q, rm_base_q
  ) | own_skip(
      slip_prev, slip_prev_time, slip_prev_dir, rm_base_q
  );
  wire rm_track_skip = own_skip(
      slip_prev, slip_prev_time, slip_prev_dir, sfd_rmarker[NVU_TIME_W-1:NVU_SUB_W]
  );

  // ==========================================================================
  // Sequencing
  // ==========================================================================
  assign win_clear  = drop | seq_abort | verdict | start | check_abandon;
  assign proj_clear = start | drop | seq_abort | leave;
  assign hist_clear = start | check_restart;
  assign hist_shift = dec_valid & st_follow & ~seq_abort & ~start & ~drop & ~leave;
  assign rec_begin  = seek_go | shift_go;

  // Check state and decision count of the current window grid
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_ok_q <= 1'b0;
      decs_q   <= 5'd0;
      shift_go <= 1'b0;
    end else begin
      shift_go <= check_restart & ~seq_abort & ~drop;
      if (seq_abort || start || drop || check_restart) begin
        chk_ok_q <= 1'b0;
        decs_q   <= 5'd0;
      end else begin
        if (check_pass) chk_ok_q <= 1'b1;
        if (dec_valid && st_follow && decs_q != 5'd16) decs_q <= decs_q + 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_q             <= NVU_SFD_ST_IDLE;
      acc_open_q       <= 1'b0;
      acc_started_q    <= 1'b0;
      tpl_frozen       <= 1'b0;
      j_q              <= 4'd0;
      hist_q           <= {(NVU_PULSE_W * HIST) {1'b0}};
      tpl_decs_q       <= 5'd0;
      commit_sym_q     <= {NVU_SFD_IDX_W{1'b0}};
      srch_q           <= 1'b0;
      acc_cand_q       <= {NVU_SMPT_W{1'b0}};
      acc_idx_q        <= {NVU_SFD_IDX_W{1'b0}};
      srch_adj_q       <= 3'sd0;
      acc_sym          <= {NVU_SFD_IDX_W{1'b0}};
      c4_q             <= 1'b0;
      c5_q             <= 1'b0;
      rm_base_q        <= {NVU_SMPT_W{1'b0}};
      rm_base_skip_q   <= 1'b0;
      pend_v_q         <= 1'b0;
      pend_t_q         <= {NVU_SMPT_W{1'b0}};
      pend_d_q         <= 1'b0;
      sfd_acc_start    <= 1'b0;
      sfd_acc_time     <= {NVU_SMPT_W{1'b0}};
      cmd_freeze       <= 1'b0;
      cmd_resume       <= 1'b0;
      cmd_sym          <= {NVU_SFD_IDX_W{1'b0}};
      sfd_commit       <= 1'b0;
      sfd_confirm      <= 1'b0;
      sfd_cancel       <= 1'b0;
      sfd_rmarker      <= {NVU_TIME_W{1'b0}};
      sfd_rmarker_skip <= 1'b0;
    end else begin
      sfd_acc_start <= 1'b0;
      cmd_freeze    <= 1'b0;
      cmd_resume    <= 1'b0;
      sfd_commit    <= 1'b0;
      sfd_confirm   <= 1'b0;
      sfd_cancel    <= 1'b0;
      c4_q          <= 1'b0;
      c5_q          <= 1'b0;

      if (seq_abort) begin
        st_q          <= NVU_SFD_ST_IDLE;
        acc_open_q    <= 1'b0;
        acc_started_q <= 1'b0;
        tpl_frozen    <= 1'b0;
        srch_q        <= 1'b0;
      end else if (start) begin
        st_q          <= NVU_SFD_ST_TRACK;
        acc_open_q    <= 1'b0;
        acc_started_q <= 1'b0;
        tpl_frozen    <= 1'b0;
        srch_q        <= 1'b0;
        j_q           <= 4'd0;
        hist_q        <= {(NVU_PULSE_W * HIST) {1'b0}};
        tpl_decs_q    <= 5'd0;
      end else if (drop) begin
        st_q          <= NVU_SFD_ST_IDLE;
        sfd_cancel    <= acc_open_q;
        acc_open_q    <= 1'b0;
        acc_started_q <= 1'b0;
        tpl_frozen    <= 1'b0;
        srch_q        <= 1'b0;
      end else if (check_restart) begin
        // nvu_cir drops the accumulation itself, so no cancel
        st_q          <= NVU_SFD_ST_TRACK;
        acc_open_q    <= 1'b0;
        acc_started_q <= 1'b0;
        tpl_frozen    <= 1'b0;
        srch_q        <= 1'b0;
        j_q           <= 4'd0;
        hist_q        <= {(NVU_PULSE_W * HIST) {1'b0}};
        tpl_decs_q    <= 5'd0;
      end else if (check_abandon) begin
        // The open accumulation is kept for the cancel of a phase exit
        st_q          <= NVU_SFD_ST_WAIT;
        acc_started_q <= 1'b0;
        tpl_frozen    <= 1'b0;
        srch_q        <= 1'b0;
      end else begin
        // Decision history
        if (dec_valid && st_follow) begin
          hist_q <= hist_next;
          if (tpl_decs_q < 5'd16) tpl_decs_q <= tpl_decs;
        end

        // Preamble end and SFD symbols
        if (depart_evt && !commit_fail) begin
          cmd_freeze <= 1'b1;
          cmd_sym    <= dec_sym;
          tpl_frozen <= 1'b1;
        end
        if (commit_pass) begin
          st_q         <= NVU_SFD_ST_COMMIT;
          commit_sym_q <= dec_sym;
          c4_q         <= 1'b1;
        end else if (commit_fail) begin
          st_q       <= NVU_SFD_ST_TRACK;
          cmd_resume <= ~depart_evt;
          cmd_sym    <= dec_sym;
          tpl_frozen <= 1'b0;
        end else if (in_sfd) begin
          st_q <= NVU_SFD_ST_SFD;
          j_q  <= j_cur + 1'b1;
        end

        // Verdict on the last symbol
        if (verdict_ok) begin
          st_q        <= NVU_SFD_ST_LOCK;
          sfd_confirm <= 1'b1;
          acc_open_q  <= 1'b0;
        end else if (verdict) begin
          st_q          <= NVU_SFD_ST_IDLE;
          sfd_cancel    <= 1'b1;
          acc_open_q    <= 1'b0;
          acc_started_q <= 1'b0;
          tpl_frozen    <= 1'b0;
        end

        // CIR start search
        if (srch_go) begin
          srch_q     <= 1'b1;
          acc_cand_q <= next_start + NVU_SFD_PRE - peak_tap_ext;
          acc_idx_q  <= next_idx;
          srch_adj_q <= hold_step + slip_step;
        end else if (acc_ok) begin
          srch_q        <= 1'b0;
          acc_started_q <= 1'b1;
          acc_open_q    <= 1'b1;
          acc_sym       <= acc_idx_q;
          sfd_acc_start <= 1'b1;
          sfd_acc_time  <= acc_cand_q + srch_adj_ext;
        end else if (srch_q) begin
          acc_cand_q <= acc_cand_q + sym_len_ext;
          acc_idx_q  <= acc_idx_q + 1'b1;
          srch_adj_q <= srch_adj_q + slip_step;
        end

        // RMARKER, base then slips
        if (c4_q) begin
          c5_q           <= 1'b1;
          rm_base_q      <= rm_base;
          rm_base_skip_q <= next_skip & (rm_ahead != 1);
          pend_v_q       <= hold_valid;
          pend_t_q       <= hold_time;
          pend_d_q       <= hold_dir;
        end
        if (c5_q) begin
          sfd_commit       <= 1'b1;
          sfd_rmarker      <= {rm_base_q + rm_adj_ext, {NVU_SUB_W{1'b0}}};
          sfd_rmarker_skip <= rm_skip;
        end else if (st_commit && !c4_q) begin
          // In the c4 cycle the registered slip is already in the held copy
          sfd_rmarker <= {sfd_rmarker[NVU_TIME_W-1:NVU_SUB_W] + rm_track_ext, {NVU_SUB_W{1'b0}}};
          if (rm_track_skip) sfd_rmarker_skip <= 1'b1;
        end
      end
    end
  end

endmodule
