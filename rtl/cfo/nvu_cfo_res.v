// ============================================================================
// nvu_cfo_res.v : delayed residual, accumulation statistics and reports
// ============================================================================
module nvu_cfo_res (
    clk,
    rst_n,
    res_begin,
    res_active,
    res_restart,
    drift_res,
    rfe_dly_cyc,
    sfd_acc_start,
    sfd_acc_time,
    sfd_acc_on,
    sfd_acc_sym,
    sfd_acc_neg,
    sfd_acc_zero,
    sfd_acc_wt,
    sfd_commit,
    sfd_confirm,
    sfd_rmarker,
    sfd_rmarker_skip,
    cfg_sts_segs,
    time_last,
    slips_last,
    res_ref_load,
    res_ref_low,
    res_ref_high,
    cfo_res_rmarker,
    cfo_res_mean,
    cfo_res_span,
    cfo_res_sts,
    cfo_span_sts,
    cfo_res_tpl,
    cfo_res_valid,
    cfo_res_live,
    res_acc_over,
    res_ref_take,
    res_mark_take,
    res_mark_skip,
    res_sts_clear,
    res_sts_take,
    res_pre_count,
    res_pre_time,
    res_pre_slips,
    res_sts_count
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_rfe_defs.vh"
  `include "nvu_sfd_defs.vh"
  `include "nvu_cfo_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer READ_BACK = NVU_RFE_DLY_CYC - 2;
  localparam [NVU_CFO_RAM_AW-1:0] READ_LAG = READ_BACK[NVU_CFO_RAM_AW-1:0];
  localparam integer STALE_CYC = NVU_RFE_DLY_CYC - 1;
  localparam [NVU_CFO_RAM_AW-1:0] STALE_LAST = STALE_CYC[NVU_CFO_RAM_AW-1:0];
  localparam integer SUM_W = NVU_CFO_SUM_W;
  localparam integer CNT_W = NVU_CFO_CNT_W;
  localparam integer VAL_W = NVU_CFO_VAL_W;
  localparam integer SYM_CNT_W = NVU_CFO_SYM_CNT_W;
  localparam integer SYM_SUM_W = VAL_W + SYM_CNT_W;
  localparam integer SYM_IDX_W = 4;
  localparam integer T_W = NVU_CFO_CNT_W;
  localparam integer K_W = NVU_CFO_SLIP_CNT_W;
  localparam integer ST_W = NVU_CFO_DRIFT_ST_W;
  localparam integer SK_W = NVU_CFO_DRIFT_SK_W;
  localparam integer SYM_ST_W = T_W + SYM_CNT_W;
  localparam integer SYM_SK_W = K_W + SYM_CNT_W;
  localparam [SYM_CNT_W-1:0] TPL_SYMS = NVU_SFD_TPL_MAX[SYM_CNT_W-1:0];
  localparam integer SQ_W = NVU_CFO_SQ_W;
  localparam integer SUM_SQ_W = NVU_CFO_SUM_SQ_W;
  localparam integer SYM_SQ_W = NVU_CFO_SYM_SQ_W;
  localparam integer STS_SQ_W = NVU_CFO_STS_SQ_W;
  localparam integer WT_SQ_W = NVU_CFO_WT_SQ_W;
  localparam signed [VAL_W-1:0] ROUND_BIAS = 16'sd8;
  localparam signed [VAL_W-1:0] MARK_SKIP_BIAS = $signed(NVU_CFO_SLIP_STEP) + ROUND_BIAS;

  input wire clk;
  input wire rst_n;
  input wire res_begin;
  input wire res_active;
  input wire res_restart;
  input wire [VAL_W-1:0] drift_res;
  input wire [NVU_CYC_W-1:0] rfe_dly_cyc;
  input wire sfd_acc_start;
  input wire sfd_acc_on;
  input wire sfd_acc_sym;
  input wire [NVU_SFD_MAX-1:0] sfd_acc_neg;
  input wire [NVU_SFD_MAX-1:0] sfd_acc_zero;
  input wire sfd_acc_wt;
  input wire sfd_commit;
  input wire sfd_confirm;
  // Only the cycle tag of the start and the whole sample of the RMARKER are used
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [NVU_SMPT_W-1:0] sfd_acc_time;
  input wire [NVU_TIME_W-1:0] sfd_rmarker;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire sfd_rmarker_skip;
  input wire [NVU_STSSEG_W-1:0] cfg_sts_segs;
  input wire [T_W-1:0] time_last;
  input wire [K_W-1:0] slips_last;
  output reg res_ref_load;
  output wire [VAL_W-1:0] res_ref_low;
  output wire [VAL_W-1:0] res_ref_high;
  output reg [NVU_CFO_REP_W-1:0] cfo_res_rmarker;
  output reg [NVU_CFO_REP_W-1:0] cfo_res_mean;
  output reg [NVU_CFO_SPAN_W-1:0] cfo_res_span;
  output reg [NVU_CFO_REP_W-1:0] cfo_res_sts;
  output reg [NVU_CFO_SPAN_W-1:0] cfo_span_sts;
  output reg [NVU_CFO_REP_W-1:0] cfo_res_tpl;
  output reg cfo_res_valid;
  output reg [NVU_CFO_REP_W-1:0] cfo_res_live;
  output wire res_acc_over;
  output wire res_ref_take;
  output wire res_mark_take;
  output wire res_mark_skip;
  output wire res_sts_clear;
  output wire res_sts_take;
  output wire [CNT_W:0] res_pre_count;
  output reg [ST_W:0] res_pre_time;
  output reg [SK_W:0] res_pre_slips;
  output wire [CNT_W-1:0] res_sts_count;

  integer i;

  // ==========================================================================
  // Delayed residual
  // ==========================================================================
  // Port B reads one cycle ahead of the delayed stream and the word is
  // registered once, so the residual of the delayed samples of a cycle is a
  // register in that same cycle.
  reg [NVU_CFO_RAM_AW-1:0] wr_ptr_q;
  wire [VAL_W-1:0] ram_b_rdata;
  reg signed [VAL_W-1:0] dly_res;
  reg signed [VAL_W-1:0] dly_res_q;

  // Port A only writes
  /* verilator lint_off UNUSEDSIGNAL */
  wire [VAL_W-1:0] ram_a_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= {NVU_CFO_RAM_AW{1'b0}};
    end else begin
      wr_ptr_q <= wr_ptr_q + 1'b1;
    end
  end

  nvu_ram_2p #(
      .DEPTH(NVU_CFO_RAM_DEPTH),
      .WIDTH(VAL_W),
      .AW   (NVU_CFO_RAM_AW)
  ) u_ram (
      .clk    (clk),
      .a_en   (1'b1),
      .a_we   (1'b1),
      .a_addr (wr_ptr_q),
      .a_wdata(drift_res),
      .a_rdata(ram_a_rdata),
      .b_en   (1'b1),
      .b_we   (1'b0),
      .b_addr (wr_ptr_q - READ_LAG),
      .b_wdata({VAL_W{1'b0}}),
      .b_rdata(ram_b_rdata)
  );

  // The square lines up with dly_res_q
  reg [SQ_W-1:0] dly_square_q;
  // A square is at most 2^30, so the top bit is always clear
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [2*VAL_W-1:0] dly_product = dly_res * dly_res;
  /* verilator lint_on UNUSEDSIGNAL */

  // Words written up to the acq_detect cycle hold R of an earlier frame. They
  // are read as 0 until the first word of the cleared R comes back, so the
  // delayed cycles before the detection carry R_d = 0.
  reg [NVU_CFO_RAM_AW-1:0] stale_cnt_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_cnt_q <= {NVU_CFO_RAM_AW{1'b0}};
    end else if (res_begin) begin
      stale_cnt_q <= STALE_LAST;
    end else if (stale_cnt_q != {NVU_CFO_RAM_AW{1'b0}}) begin
      stale_cnt_q <= stale_cnt_q - 1'b1;
    end
  end

  wire ring_stale = res_begin | (stale_cnt_q != {NVU_CFO_RAM_AW{1'b0}});
  wire [VAL_W-1:0] ring_word = ring_stale ? {VAL_W{1'b0}} : ram_b_rdata;

  always @(posedge clk) begin
    dly_res      <= ring_word;
    dly_res_q    <= dly_res;
    dly_square_q <= dly_product[SQ_W-1:0];
  end

  wire signed [VAL_W-1:0] next_round = ($signed(ring_word) + 16'sd8) >>> 4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfo_res_live <= {NVU_CFO_REP_W{1'b0}};
    end else if (res_active) begin
      cfo_res_live <= next_round;
    end
  end

  // ==========================================================================
  // Reference capture and RMARKER residual
  // ==========================================================================
  reg [NVU_CYC_W-1:0] start_cyc_q;
  reg ref_arm_q;
  reg mark_arm_q;

  wire ref_hit = ref_arm_q & (rfe_dly_cyc == start_cyc_q);
  wire mark_hit = mark_arm_q & (rfe_dly_cyc == sfd_rmarker[NVU_TIME_W-1:NVU_CYC_LSB]);

  // Slips start at lane 0, so every slip of the RMARKER cycle lies inside the
  // RMARKER. A SKIP at the RMARKER's own sample that left it on lane 7 lies in
  // the next cycle, and its step of one sample is added here.
  wire mark_skip = sfd_rmarker_skip & (sfd_rmarker[NVU_CYC_LSB-1:NVU_SUB_W] == {NVU_LANE_W{1'b1}});
  wire signed [VAL_W-1:0] mark_bias = mark_skip ? MARK_SKIP_BIAS : ROUND_BIAS;
  wire signed [VAL_W-1:0] mark_round = (dly_res + mark_bias) >>> 4;

  // A start in the cycle of a restart belongs to the new accumulation
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_cyc_q     <= {NVU_CYC_W{1'b0}};
      ref_arm_q       <= 1'b0;
      mark_arm_q      <= 1'b0;
      res_ref_load    <= 1'b0;
      cfo_res_rmarker <= {NVU_CFO_REP_W{1'b0}};
    end else if (res_begin || !res_active) begin
      ref_arm_q    <= 1'b0;
      mark_arm_q   <= 1'b0;
      res_ref_load <= 1'b0;
      if (res_begin) cfo_res_rmarker <= {NVU_CFO_REP_W{1'b0}};
    end else begin
      res_ref_load <= ref_hit & ~res_restart;
      if (sfd_acc_start) begin
        start_cyc_q <= sfd_acc_time[NVU_SMPT_W-1:NVU_LANE_W];
        ref_arm_q   <= 1'b1;
      end else if (ref_hit || res_restart) begin
        ref_arm_q <= 1'b0;
      end
      if (res_restart) begin
        mark_arm_q      <= 1'b0;
        cfo_res_rmarker <= {NVU_CFO_REP_W{1'b0}};
      end else if (sfd_commit) begin
        mark_arm_q <= 1'b1;
      end else if (mark_hit) begin
        mark_arm_q      <= 1'b0;
        cfo_res_rmarker <= mark_round;
      end
    end
  end

  // ==========================================================================
  // STS segments in delayed time, counted from the RMARKER cycle
  // ==========================================================================
  reg sts_run_q;
  reg [NVU_CFO_STS_CYC_W-1:0] sts_pos_q;
  reg [2:0] sts_seg_q;
  reg sts_end_q;

  wire [2:0] sts_segs = (cfg_sts_segs == NVU_STS_FOUR) ? 3'd4 : {1'b0, cfg_sts_segs};
  wire sts_in = sts_run_q & (sts_pos_q >= NVU_CFO_STS_GAP_CYC[NVU_CFO_STS_CYC_W-1:0]);
  wire sts_wrap = sts_run_q & (sts_pos_q == NVU_CFO_STS_PERIOD_CYC[NVU_CFO_STS_CYC_W-1:0] - 1'b1);
  wire sts_last = sts_wrap & (sts_seg_q == sts_segs - 1'b1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sts_run_q <= 1'b0;
      sts_pos_q <= {NVU_CFO_STS_CYC_W{1'b0}};
      sts_seg_q <= 3'd0;
      sts_end_q <= 1'b0;
    end else if (res_begin || !res_active || res_restart) begin
      sts_run_q <= 1'b0;
      sts_end_q <= 1'b0;
    end else begin
      sts_end_q <= sts_last;
      if (mark_hit) begin
        sts_run_q <= (sts_segs != 3'd0);
        sts_pos_q <= {{(NVU_CFO_STS_CYC_W - 1) {1'b0}}, 1'b1};
        sts_seg_q <= 3'd0;
      end else if (sts_last) begin
        sts_run_q <= 1'b0;
      end else if (sts_wrap) begin
        sts_pos_q <= {NVU_CFO_STS_CYC_W{1'b0}};
        sts_seg_q <= sts_seg_q + 1'b1;
      end else if (sts_run_q) begin
        sts_pos_q <= sts_pos_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Preamble and STS sets
  // ==========================================================================
  reg signed [SUM_W-1:0] pre_sum_q;
  reg [CNT_W-1:0] pre_cnt_q;
  reg [SUM_SQ_W-1:0] pre_sq_q;
  reg [ST_W-1:0] pre_time_q;
  reg signed [SK_W-1:0] pre_slips_q;
  reg signed [SUM_W-1:0] sts_sum_q;
  reg [CNT_W-1:0] sts_cnt_q;
  reg [STS_SQ_W-1:0] sts_sq_q;
  reg sts_sq_take_q;

  wire pre_clear = res_begin | res_restart | sfd_acc_start;
  wire pre_take = res_active & sfd_acc_on;
  wire sts_take = res_active & sts_in;
  wire sts_clear = res_begin | res_restart | sfd_confirm;
  wire signed [SUM_W-1:0] dly_ext = {{(SUM_W - VAL_W) {dly_res_q[VAL_W-1]}}, dly_res_q};
  wire signed [SUM_W-1:0] dly_now_ext = {{(SUM_W - VAL_W) {dly_res[VAL_W-1]}}, dly_res};
  wire [ST_W-1:0] time_last_ext = {{(ST_W - T_W) {1'b0}}, time_last};
  wire signed [SK_W-1:0] slips_last_ext = {{(SK_W - K_W) {slips_last[K_W-1]}}, slips_last};
  wire [SUM_SQ_W-1:0] square_ext = {{(SUM_SQ_W - SQ_W) {1'b0}}, dly_square_q};
  wire [STS_SQ_W-1:0] square_sts_ext = {{(STS_SQ_W - SQ_W) {1'b0}}, dly_square_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_sum_q   <= {SUM_W{1'b0}};
      pre_cnt_q   <= {CNT_W{1'b0}};
      pre_sq_q    <= {SUM_SQ_W{1'b0}};
      pre_time_q  <= {ST_W{1'b0}};
      pre_slips_q <= {SK_W{1'b0}};
    end else if (pre_clear) begin
      pre_sum_q   <= {SUM_W{1'b0}};
      pre_cnt_q   <= {CNT_W{1'b0}};
      pre_sq_q    <= {SUM_SQ_W{1'b0}};
      pre_time_q  <= {ST_W{1'b0}};
      pre_slips_q <= {SK_W{1'b0}};
    end else if (pre_take) begin
      pre_sum_q   <= pre_sum_q + dly_ext;
      pre_sq_q    <= pre_sq_q + square_ext;
      pre_time_q  <= pre_time_q + time_last_ext;
      pre_slips_q <= pre_slips_q + slips_last_ext;
      if (pre_cnt_q != {CNT_W{1'b1}}) pre_cnt_q <= pre_cnt_q + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sts_sum_q <= {SUM_W{1'b0}};
      sts_cnt_q <= {CNT_W{1'b0}};
    end else if (sts_clear) begin
      sts_sum_q <= {SUM_W{1'b0}};
      sts_cnt_q <= {CNT_W{1'b0}};
    end else if (sts_take) begin
      sts_sum_q <= sts_sum_q + dly_now_ext;
      if (sts_cnt_q != {CNT_W{1'b1}}) sts_cnt_q <= sts_cnt_q + 1'b1;
    end
  end

  // The STS set takes the residual of its own cycle, whose square is ready
  // one cycle later, so the square sum runs one cycle behind the sum.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sts_sq_q      <= {STS_SQ_W{1'b0}};
      sts_sq_take_q <= 1'b0;
    end else if (sts_clear) begin
      sts_sq_q      <= {STS_SQ_W{1'b0}};
      sts_sq_take_q <= 1'b0;
    end else begin
      sts_sq_take_q <= sts_take;
      if (sts_sq_take_q) sts_sq_q <= sts_sq_q + square_sts_ext;
    end
  end

  // ==========================================================================
  // Template set and its range
  // ==========================================================================
  // The template keeps the first 64 accumulated symbols, and slips are centred
  // on their range rather than on the range of a longer CIR accumulation.
  reg sym_q;
  reg [SYM_CNT_W-1:0] tpl_cnt_q;
  reg signed [VAL_W-1:0] tpl_lo_q;
  reg signed [VAL_W-1:0] tpl_hi_q;
  reg signed [SUM_W-1:0] tpl_sum_q;
  reg [CNT_W-1:0] tpl_cycles_q;

  wire tpl_empty = (tpl_cnt_q == {SYM_CNT_W{1'b0}});
  wire tpl_new = sym_q & pre_take & (tpl_cnt_q != TPL_SYMS + 1'b1);
  wire tpl_take = pre_take & (tpl_new ? (tpl_cnt_q < TPL_SYMS) : (~tpl_empty & (tpl_cnt_q <= TPL_SYMS)));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tpl_cnt_q    <= {SYM_CNT_W{1'b0}};
      tpl_lo_q     <= {VAL_W{1'b0}};
      tpl_hi_q     <= {VAL_W{1'b0}};
      tpl_sum_q    <= {SUM_W{1'b0}};
      tpl_cycles_q <= {CNT_W{1'b0}};
    end else if (pre_clear) begin
      tpl_cnt_q    <= {SYM_CNT_W{1'b0}};
      tpl_lo_q     <= {VAL_W{1'b0}};
      tpl_hi_q     <= {VAL_W{1'b0}};
      tpl_sum_q    <= {SUM_W{1'b0}};
      tpl_cycles_q <= {CNT_W{1'b0}};
    end else begin
      if (tpl_new) tpl_cnt_q <= tpl_cnt_q + 1'b1;
      if (tpl_take && (tpl_empty || dly_res_q < tpl_lo_q)) tpl_lo_q <= dly_res_q;
      if (tpl_take && (tpl_empty || dly_res_q > tpl_hi_q)) tpl_hi_q <= dly_res_q;
      if (tpl_take) begin
        tpl_sum_q    <= tpl_sum_q + dly_ext;
        tpl_cycles_q <= tpl_cycles_q + 1'b1;
      end
    end
  end

  assign res_ref_low  = tpl_lo_q;
  assign res_ref_high = tpl_hi_q;

  // ==========================================================================
  // Ring of the last symbols, for their SFD weights
  // ==========================================================================
  // Entry 0 holds the symbol that started last. The entries stop moving with
  // the confirm, so they line up with the history that nvu_sfd takes then.
  reg ring_run_q;
  reg signed [SYM_SUM_W-1:0] ring_sum[0:NVU_SFD_MAX-1];
  reg [SYM_CNT_W-1:0] ring_cnt[0:NVU_SFD_MAX-1];
  reg [SYM_SQ_W-1:0] ring_sq[0:NVU_SFD_MAX-1];
  reg [SYM_ST_W-1:0] ring_time[0:NVU_SFD_MAX-1];
  reg signed [SYM_SK_W-1:0] ring_slips[0:NVU_SFD_MAX-1];
  reg [NVU_SFD_MAX-1:0] ring_tpl;

  wire signed [SYM_SUM_W-1:0] dly_sym_ext = {{(SYM_SUM_W - VAL_W) {dly_res_q[VAL_W-1]}}, dly_res_q};
  wire [SYM_ST_W-1:0] time_sym_ext = {{(SYM_ST_W - T_W) {1'b0}}, time_last};
  wire [SYM_SQ_W-1:0] square_sym_ext = {{(SYM_SQ_W - SQ_W) {1'b0}}, dly_square_q};
  wire signed [SYM_SK_W-1:0] slips_sym_ext = {{(SYM_SK_W - K_W) {slips_last[K_W-1]}}, slips_last};
  wire ring_push = sym_q & ring_run_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_q      <= 1'b0;
      ring_run_q <= 1'b0;
    end else if (res_begin || !res_active) begin
      sym_q      <= 1'b0;
      ring_run_q <= 1'b0;
    end else begin
      sym_q <= sfd_acc_sym;
      if (sfd_acc_start) ring_run_q <= 1'b1;
      else if (sfd_confirm || res_restart) ring_run_q <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_tpl <= {NVU_SFD_MAX{1'b0}};
      for (i = 0; i < NVU_SFD_MAX; i = i + 1) begin
        ring_sum[i]   <= {SYM_SUM_W{1'b0}};
        ring_cnt[i]   <= {SYM_CNT_W{1'b0}};
        ring_sq[i]    <= {SYM_SQ_W{1'b0}};
        ring_time[i]  <= {SYM_ST_W{1'b0}};
        ring_slips[i] <= {SYM_SK_W{1'b0}};
      end
    end else if (pre_clear) begin
      ring_tpl <= {NVU_SFD_MAX{1'b0}};
      for (i = 0; i < NVU_SFD_MAX; i = i + 1) begin
        ring_sum[i]   <= {SYM_SUM_W{1'b0}};
        ring_cnt[i]   <= {SYM_CNT_W{1'b0}};
        ring_sq[i]    <= {SYM_SQ_W{1'b0}};
        ring_time[i]  <= {SYM_ST_W{1'b0}};
        ring_slips[i] <= {SYM_SK_W{1'b0}};
      end
    end else if (ring_push) begin
      ring_tpl <= {ring_tpl[NVU_SFD_MAX-2:0], tpl_take};
      for (i = 1; i < NVU_SFD_MAX; i = i + 1) begin
        ring_sum[i]   <= ring_sum[i-1];
        ring_cnt[i]   <= ring_cnt[i-1];
        ring_sq[i]    <= ring_sq[i-1];
        ring_time[i]  <= ring_time[i-1];
        ring_slips[i] <= ring_slips[i-1];
      end
      ring_sum[0]   <= pre_take ? dly_sym_ext : {SYM_SUM_W{1'b0}};
      ring_cnt[0]   <= {{(SYM_CNT_W - 1) {1'b0}}, pre_take};
      ring_sq[0]    <= pre_take ? square_sym_ext : {SYM_SQ_W{1'b0}};
      ring_time[0]  <= pre_take ? time_sym_ext : {SYM_ST_W{1'b0}};
      ring_slips[0] <= pre_take ? slips_sym_ext : {SYM_SK_W{1'b0}};
    end else if (pre_take) begin
      ring_sum[0]   <= ring_sum[0] + dly_sym_ext;
      ring_cnt[0]   <= ring_cnt[0] + 1'b1;
      ring_sq[0]    <= ring_sq[0] + square_sym_ext;
      ring_time[0]  <= ring_time[0] + time_sym_ext;
      ring_slips[0] <= ring_slips[0] + slips_sym_ext;
    end
  end

  // ==========================================================================
  // Weighted sums, one ring entry per cycle
  // ==========================================================================
  // An SFD symbol of element 0 entered the CIR with weight 0 and one of -1
  // with weight -1, so the first is taken out once and the second twice.
  reg wt_busy_q;
  reg wt_done_q;
  reg [SYM_IDX_W-1:0] wt_idx_q;
  reg [NVU_SFD_MAX-1:0] wt_neg_q;
  reg [NVU_SFD_MAX-1:0] wt_zero_q;
  reg signed [SUM_W-1:0] wt_sum_q;
  reg signed [CNT_W:0] wt_cnt_q;
  reg signed [WT_SQ_W-1:0] wt_sq_q;
  reg signed [SUM_W-1:0] wt_tpl_sum_q;
  reg signed [CNT_W:0] wt_tpl_cnt_q;

  wire signed [SYM_SUM_W-1:0] wt_entry = ring_sum[wt_idx_q];
  wire [SYM_CNT_W-1:0] wt_entry_cnt = ring_cnt[wt_idx_q];
  wire [SYM_SQ_W-1:0] wt_entry_sq = ring_sq[wt_idx_q];
  wire signed [WT_SQ_W-1:0] wt_entry_sq_ext = {{(WT_SQ_W - SYM_SQ_W) {1'b0}}, wt_entry_sq};
  wire [SYM_ST_W-1:0] wt_entry_time = ring_time[wt_idx_q];
  wire signed [SYM_SK_W-1:0] wt_entry_slips = ring_slips[wt_idx_q];
  wire signed [SUM_W-1:0] wt_entry_ext = {{(SUM_W - SYM_SUM_W) {wt_entry[SYM_SUM_W-1]}}, wt_entry};
  wire signed [CNT_W:0] wt_entry_cnt_ext = {{(CNT_W + 1 - SYM_CNT_W) {1'b0}}, wt_entry_cnt};
  wire signed [ST_W:0] wt_time_ext = {{(ST_W + 1 - SYM_ST_W) {1'b0}}, wt_entry_time};
  wire signed [SK_W:0] wt_slips_ext = {
    {(SK_W + 1 - SYM_SK_W) {wt_entry_slips[SYM_SK_W-1]}}, wt_entry_slips
  };
  wire wt_neg = wt_neg_q[wt_idx_q];
  wire wt_zero = wt_zero_q[wt_idx_q];
  wire wt_in_tpl = ring_tpl[wt_idx_q];
  wire wt_last = wt_busy_q & (wt_idx_q == {SYM_IDX_W{1'b1}});
  wire wt_stop = res_begin | ~res_active | res_restart;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wt_busy_q    <= 1'b0;
      wt_done_q    <= 1'b0;
      wt_idx_q     <= {SYM_IDX_W{1'b0}};
      wt_neg_q     <= {NVU_SFD_MAX{1'b0}};
      wt_zero_q    <= {NVU_SFD_MAX{1'b0}};
      wt_sum_q     <= {SUM_W{1'b0}};
      wt_cnt_q     <= {(CNT_W + 1) {1'b0}};
      wt_sq_q      <= {WT_SQ_W{1'b0}};
      wt_tpl_sum_q <= {SUM_W{1'b0}};
      wt_tpl_cnt_q <= {(CNT_W + 1) {1'b0}};
    end else if (wt_stop) begin
      wt_busy_q <= 1'b0;
      wt_done_q <= 1'b0;
    end else begin
      wt_done_q <= wt_last;
      if (sfd_acc_wt) begin
        wt_busy_q    <= 1'b1;
        wt_idx_q     <= {SYM_IDX_W{1'b0}};
        wt_neg_q     <= sfd_acc_neg;
        wt_zero_q    <= sfd_acc_zero;
        wt_sum_q     <= pre_sum_q;
        wt_cnt_q     <= {1'b0, pre_cnt_q};
        wt_sq_q      <= {1'b0, pre_sq_q};
        wt_tpl_sum_q <= tpl_sum_q;
        wt_tpl_cnt_q <= {1'b0, tpl_cycles_q};
      end else if (wt_busy_q) begin
        wt_idx_q <= wt_idx_q + 1'b1;
        if (wt_last) wt_busy_q <= 1'b0;
        if (wt_neg) begin
          wt_sum_q <= wt_sum_q - (wt_entry_ext <<< 1);
          wt_cnt_q <= wt_cnt_q - (wt_entry_cnt_ext <<< 1);
          wt_sq_q  <= wt_sq_q - (wt_entry_sq_ext <<< 1);
        end else if (wt_zero) begin
          wt_sum_q <= wt_sum_q - wt_entry_ext;
          wt_cnt_q <= wt_cnt_q - wt_entry_cnt_ext;
          wt_sq_q  <= wt_sq_q - wt_entry_sq_ext;
        end
        if (wt_in_tpl && wt_neg) begin
          wt_tpl_sum_q <= wt_tpl_sum_q - (wt_entry_ext <<< 1);
          wt_tpl_cnt_q <= wt_tpl_cnt_q - (wt_entry_cnt_ext <<< 1);
        end else if (wt_in_tpl && wt_zero) begin
          wt_tpl_sum_q <= wt_tpl_sum_q - wt_entry_ext;
          wt_tpl_cnt_q <= wt_tpl_cnt_q - wt_entry_cnt_ext;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_pre_time  <= {(ST_W + 1) {1'b0}};
      res_pre_slips <= {(SK_W + 1) {1'b0}};
    end else if (res_begin || res_restart) begin
      res_pre_time  <= {(ST_W + 1) {1'b0}};
      res_pre_slips <= {(SK_W + 1) {1'b0}};
    end else if (res_active && sfd_acc_wt) begin
      res_pre_time  <= {1'b0, pre_time_q};
      res_pre_slips <= {pre_slips_q[SK_W-1], pre_slips_q};
    end else if (res_active && wt_busy_q) begin
      if (wt_neg) begin
        res_pre_time  <= $signed(res_pre_time) - (wt_time_ext <<< 1);
        res_pre_slips <= $signed(res_pre_slips) - (wt_slips_ext <<< 1);
      end else if (wt_zero) begin
        res_pre_time  <= $signed(res_pre_time) - wt_time_ext;
        res_pre_slips <= $signed(res_pre_slips) - wt_slips_ext;
      end
    end
  end

  // ==========================================================================
  // Mean engines
  // ==========================================================================
  // One engine takes the preamble mean and later the STS mean, the other the
  // template mean in the same cycles as the preamble mean.
  reg sts_req_q;
  reg div_sts_q;

  wire mean_busy;
  wire mean_last;
  wire [NVU_CFO_REP_W-1:0] mean_value;
  wire tpl_last;
  wire [NVU_CFO_REP_W-1:0] tpl_value;
  wire mean_flush = res_begin | ~res_active | res_restart;

  // A weight count at or below zero gives a zero mean, like an empty set
  wire wt_empty = wt_cnt_q[CNT_W] | (wt_cnt_q == {(CNT_W + 1) {1'b0}});
  wire wt_tpl_empty = wt_tpl_cnt_q[CNT_W] | (wt_tpl_cnt_q == {(CNT_W + 1) {1'b0}});
  wire div_go_pre = wt_done_q;
  wire div_go_sts = sts_req_q & ~mean_busy & ~div_go_pre;
  wire div_go = div_go_pre | div_go_sts;
  wire [SUM_W-1:0] go_sum = ~div_go_pre ? sts_sum_q : wt_empty ? {SUM_W{1'b0}} : wt_sum_q;
  wire [CNT_W-1:0] go_cnt = ~div_go_pre ? sts_cnt_q : wt_empty ? {CNT_W{1'b0}} : wt_cnt_q[CNT_W-1:0];
  wire [SUM_W-1:0] tpl_go_sum = wt_tpl_empty ? {SUM_W{1'b0}} : wt_tpl_sum_q;
  wire [CNT_W-1:0] tpl_go_cnt = wt_tpl_empty ? {CNT_W{1'b0}} : wt_tpl_cnt_q[CNT_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sts_req_q <= 1'b0;
      div_sts_q <= 1'b0;
    end else if (mean_flush) begin
      sts_req_q <= 1'b0;
    end else begin
      if (div_go) div_sts_q <= div_go_sts;
      if (sts_end_q) sts_req_q <= 1'b1;
      else if (div_go_sts) sts_req_q <= 1'b0;
    end
  end

  nvu_cfo_mean u_mean (
      .clk       (clk),
      .rst_n     (rst_n),
      .mean_flush(mean_flush),
      .mean_go   (div_go),
      .mean_sum  (go_sum),
      .mean_count(go_cnt),
      .mean_busy (mean_busy),
      .mean_last (mean_last),
      .mean_value(mean_value)
  );

  // Starts with every preamble mean, so it is never busy when started
  /* verilator lint_off PINCONNECTEMPTY */
  nvu_cfo_mean u_mean_tpl (
      .clk       (clk),
      .rst_n     (rst_n),
      .mean_flush(mean_flush),
      .mean_go   (div_go_pre),
      .mean_sum  (tpl_go_sum),
      .mean_count(tpl_go_cnt),
      .mean_busy (),
      .mean_last (tpl_last),
      .mean_value(tpl_value)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // Width engine
  // ==========================================================================
  // The preamble width starts with the mean engines and the STS width once its
  // square sum has taken the last cycle of the set.
  reg width_pre_req_q;
  reg width_sts_req_q;
  reg width_sts_q;
  reg sts_end_d;

  wire width_busy;
  wire width_done;
  wire [NVU_CFO_SPAN_W-1:0] width_value;
  wire width_pre_want = width_pre_req_q | wt_done_q;
  wire width_sts_want = width_sts_req_q | sts_end_d;
  wire width_go_pre = width_pre_want & ~width_busy;
  wire width_go_sts = width_sts_want & ~width_busy & ~width_pre_want;
  wire width_go = width_go_pre | width_go_sts;
  wire [CNT_W:0] width_count = width_go_pre ? wt_cnt_q : {1'b0, sts_cnt_q};
  wire [SUM_W-1:0] width_sum = width_go_pre ? wt_sum_q : sts_sum_q;
  wire [WT_SQ_W-1:0] width_square = width_go_pre ? wt_sq_q : {{(WT_SQ_W - STS_SQ_W) {1'b0}}, sts_sq_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      width_pre_req_q <= 1'b0;
      width_sts_req_q <= 1'b0;
      width_sts_q     <= 1'b0;
      sts_end_d       <= 1'b0;
    end else if (mean_flush) begin
      width_pre_req_q <= 1'b0;
      width_sts_req_q <= 1'b0;
      sts_end_d       <= 1'b0;
    end else begin
      sts_end_d       <= sts_end_q;
      width_pre_req_q <= width_pre_want & ~width_go_pre;
      width_sts_req_q <= width_sts_want & ~width_go_sts;
      if (width_go) width_sts_q <= width_go_sts;
    end
  end

  nvu_cfo_width u_width (
      .clk         (clk),
      .rst_n       (rst_n),
      .width_flush (mean_flush),
      .width_go    (width_go),
      .width_count (width_count),
      .width_sum   (width_sum),
      .width_square(width_square),
      .width_busy  (width_busy),
      .width_done  (width_done),
      .width_value (width_value)
  );

  // ==========================================================================
  // Reports
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfo_res_mean  <= {NVU_CFO_REP_W{1'b0}};
      cfo_res_span  <= {NVU_CFO_SPAN_W{1'b0}};
      cfo_res_sts   <= {NVU_CFO_REP_W{1'b0}};
      cfo_span_sts  <= {NVU_CFO_SPAN_W{1'b0}};
      cfo_res_tpl   <= {NVU_CFO_REP_W{1'b0}};
      cfo_res_valid <= 1'b0;
    end else if (res_begin || res_restart) begin
      cfo_res_mean  <= {NVU_CFO_REP_W{1'b0}};
      cfo_res_span  <= {NVU_CFO_SPAN_W{1'b0}};
      cfo_res_sts   <= {NVU_CFO_REP_W{1'b0}};
      cfo_span_sts  <= {NVU_CFO_SPAN_W{1'b0}};
      cfo_res_tpl   <= {NVU_CFO_REP_W{1'b0}};
      cfo_res_valid <= 1'b0;
    end else begin
      if (width_done && !width_sts_q) cfo_res_span <= width_value;
      if (width_done && width_sts_q) cfo_span_sts <= width_value;
      if (mean_last && res_active && !div_sts_q) begin
        cfo_res_mean  <= mean_value;
        cfo_res_valid <= 1'b1;
      end
      if (tpl_last && res_active) begin
        cfo_res_tpl <= tpl_value;
      end
      if (mean_last && res_active && div_sts_q) begin
        cfo_res_sts <= mean_value;
      end
    end
  end

  // ==========================================================================
  // Accumulations over
  // ==========================================================================
  reg sts_over_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sts_over_q <= 1'b0;
    end else if (res_begin || res_restart) begin
      sts_over_q <= 1'b0;
    end else if (sts_end_q) begin
      sts_over_q <= 1'b1;
    end
  end

  assign res_acc_over = cfo_res_valid & ((sts_segs == 3'd0) | sts_over_q);

  // ==========================================================================
  // Strobes for the time and slip sums
  // ==========================================================================
  wire run = res_active & ~res_begin & ~res_restart;

  assign res_ref_take  = run & ref_hit;
  assign res_mark_take = run & ~sfd_commit & mark_hit;
  assign res_mark_skip = mark_skip;
  assign res_sts_clear = res_begin | res_restart | sfd_confirm;
  assign res_sts_take  = sts_take;
  assign res_pre_count = wt_cnt_q;
  assign res_sts_count = sts_cnt_q;

endmodule
