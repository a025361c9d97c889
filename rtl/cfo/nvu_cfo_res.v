// ============================================================================
// nvu_cfo_res.v : delayed residual, accumulation statistics and reports
// ============================================================================
module nvu_cfo_res (
    clk,
    rst_n,
    res_begin,
    res_active,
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
    cfo_res_valid,
    res_acc_over,
    res_ref_take,
    res_mark_take,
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

  localparam integer READ_BACK = NVU_RFE_DLY_CYC - 1;
  localparam [NVU_CFO_RAM_AW-1:0] READ_LAG = READ_BACK[NVU_CFO_RAM_AW-1:0];
  localparam integer DIVISOR_W = NVU_CFO_CNT_W + 4;
  localparam integer REM_W = DIVISOR_W + 1;
  localparam integer STEP_BACK = NVU_CFO_DIV_STEPS - 1;
  localparam [NVU_CFO_DIV_STEP_W-1:0] LAST_STEP = STEP_BACK[NVU_CFO_DIV_STEP_W-1:0];
  localparam integer SYM_SUM_W = NVU_CFO_VAL_W + NVU_CFO_SYM_CNT_W;
  localparam integer SYM_IDX_W = 4;
  localparam integer T_W = NVU_CFO_CNT_W;
  localparam integer K_W = NVU_CFO_SLIP_CNT_W;
  localparam integer ST_W = NVU_CFO_DRIFT_ST_W;
  localparam integer SK_W = NVU_CFO_DRIFT_SK_W;
  localparam integer SYM_ST_W = T_W + NVU_CFO_SYM_CNT_W;
  localparam integer SYM_SK_W = K_W + NVU_CFO_SYM_CNT_W;

  input wire clk;
  input wire rst_n;
  input wire res_begin;
  input wire res_active;
  input wire [NVU_CFO_VAL_W-1:0] drift_res;
  input wire [NVU_CYC_W-1:0] rfe_dly_cyc;
  input wire sfd_acc_start;
  input wire sfd_acc_on;
  input wire sfd_acc_sym;
  input wire [NVU_SFD_MAX-1:0] sfd_acc_neg;
  input wire [NVU_SFD_MAX-1:0] sfd_acc_zero;
  input wire sfd_acc_wt;
  input wire sfd_commit;
  input wire sfd_confirm;
  // Only the cycle tags of the start and the RMARKER are compared
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [NVU_SMPT_W-1:0] sfd_acc_time;
  input wire [NVU_TIME_W-1:0] sfd_rmarker;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [NVU_STSSEG_W-1:0] cfg_sts_segs;
  input wire [T_W-1:0] time_last;
  input wire [K_W-1:0] slips_last;
  output reg res_ref_load;
  output wire [NVU_CFO_VAL_W-1:0] res_ref_low;
  output wire [NVU_CFO_VAL_W-1:0] res_ref_high;
  output reg [NVU_CFO_REP_W-1:0] cfo_res_rmarker;
  output reg [NVU_CFO_REP_W-1:0] cfo_res_mean;
  output reg [NVU_CFO_SPAN_W-1:0] cfo_res_span;
  output reg [NVU_CFO_REP_W-1:0] cfo_res_sts;
  output reg cfo_res_valid;
  output wire res_acc_over;
  output wire res_ref_take;
  output wire res_mark_take;
  output wire res_sts_clear;
  output wire res_sts_take;
  output wire [NVU_CFO_CNT_W:0] res_pre_count;
  output reg [ST_W:0] res_pre_time;
  output reg [SK_W:0] res_pre_slips;
  output wire [NVU_CFO_CNT_W-1:0] res_sts_count;

  integer i;

  // ==========================================================================
  // Delayed residual
  // ==========================================================================
  reg [NVU_CFO_RAM_AW-1:0] wr_ptr_q;
  wire [NVU_CFO_VAL_W-1:0] dly_res;
  reg signed [NVU_CFO_VAL_W-1:0] dly_res_q;

  // Port A only writes
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NVU_CFO_VAL_W-1:0] ram_a_rdata;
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
      .WIDTH(NVU_CFO_VAL_W),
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
      .b_wdata({NVU_CFO_VAL_W{1'b0}}),
      .b_rdata(dly_res)
  );

  always @(posedge clk) begin
    dly_res_q <= dly_res;
  end

  // ==========================================================================
  // Reference capture and RMARKER residual
  // ==========================================================================
  reg [NVU_CYC_W-1:0] start_cyc_q;
  reg ref_arm_q;
  reg mark_arm_q;

  wire signed [NVU_CFO_VAL_W-1:0] dly_signed = dly_res;
  wire signed [NVU_CFO_VAL_W-1:0] dly_round = (dly_signed + 16'sd8) >>> 4;
  wire ref_hit = ref_arm_q & (rfe_dly_cyc == start_cyc_q);
  wire mark_hit = mark_arm_q & (rfe_dly_cyc == sfd_rmarker[NVU_TIME_W-1:NVU_CYC_LSB]);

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
      res_ref_load <= ref_hit;
      if (sfd_acc_start) begin
        start_cyc_q <= sfd_acc_time[NVU_SMPT_W-1:NVU_LANE_W];
        ref_arm_q   <= 1'b1;
      end else if (ref_hit) begin
        ref_arm_q <= 1'b0;
      end
      if (sfd_commit) begin
        mark_arm_q <= 1'b1;
      end else if (mark_hit) begin
        mark_arm_q      <= 1'b0;
        cfo_res_rmarker <= dly_round;
      end
    end
  end

  // ==========================================================================
  // Sums over the accumulated cycles
  // ==========================================================================
  reg signed [NVU_CFO_SUM_W-1:0] pre_sum_q;
  reg [NVU_CFO_CNT_W-1:0] pre_cnt_q;
  reg signed [NVU_CFO_VAL_W-1:0] pre_min_q;
  reg signed [NVU_CFO_VAL_W-1:0] pre_max_q;
  reg signed [NVU_CFO_SUM_W-1:0] sts_sum_q;
  reg [NVU_CFO_CNT_W-1:0] sts_cnt_q;

  wire signed [NVU_CFO_SUM_W-1:0] dly_ext = {
    {(NVU_CFO_SUM_W - NVU_CFO_VAL_W) {dly_res_q[NVU_CFO_VAL_W-1]}}, dly_res_q
  };
  // STS segments in delayed time, counted from the RMARKER cycle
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
    end else if (res_begin || !res_active) begin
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

  wire pre_take = res_active & sfd_acc_on;
  wire sts_take = res_active & sts_in;
  wire signed [NVU_CFO_SUM_W-1:0] dly_now_ext = {
    {(NVU_CFO_SUM_W - NVU_CFO_VAL_W) {dly_signed[NVU_CFO_VAL_W-1]}}, dly_signed
  };
  wire pre_first = (pre_cnt_q == {NVU_CFO_CNT_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_sum_q <= {NVU_CFO_SUM_W{1'b0}};
      pre_cnt_q <= {NVU_CFO_CNT_W{1'b0}};
      pre_min_q <= {NVU_CFO_VAL_W{1'b0}};
      pre_max_q <= {NVU_CFO_VAL_W{1'b0}};
    end else if (res_begin || sfd_acc_start) begin
      pre_sum_q <= {NVU_CFO_SUM_W{1'b0}};
      pre_cnt_q <= {NVU_CFO_CNT_W{1'b0}};
      pre_min_q <= {NVU_CFO_VAL_W{1'b0}};
      pre_max_q <= {NVU_CFO_VAL_W{1'b0}};
    end else if (pre_take) begin
      pre_sum_q <= pre_sum_q + dly_ext;
      if (pre_cnt_q != {NVU_CFO_CNT_W{1'b1}}) pre_cnt_q <= pre_cnt_q + 1'b1;
      if (pre_first || dly_res_q < pre_min_q) pre_min_q <= dly_res_q;
      if (pre_first || dly_res_q > pre_max_q) pre_max_q <= dly_res_q;
    end
  end

  // Time and slip sums beside the residual
  reg [ST_W-1:0] pre_time_q;
  reg signed [SK_W-1:0] pre_slips_q;

  wire [ST_W-1:0] time_last_ext = {{(ST_W - T_W) {1'b0}}, time_last};
  wire signed [SK_W-1:0] slips_last_ext = {{(SK_W - K_W) {slips_last[K_W-1]}}, slips_last};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_time_q  <= {ST_W{1'b0}};
      pre_slips_q <= {SK_W{1'b0}};
    end else if (res_begin || sfd_acc_start) begin
      pre_time_q  <= {ST_W{1'b0}};
      pre_slips_q <= {SK_W{1'b0}};
    end else if (pre_take) begin
      pre_time_q  <= pre_time_q + time_last_ext;
      pre_slips_q <= pre_slips_q + slips_last_ext;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sts_sum_q <= {NVU_CFO_SUM_W{1'b0}};
      sts_cnt_q <= {NVU_CFO_CNT_W{1'b0}};
    end else if (res_begin || sfd_confirm) begin
      sts_sum_q <= {NVU_CFO_SUM_W{1'b0}};
      sts_cnt_q <= {NVU_CFO_CNT_W{1'b0}};
    end else if (sts_take) begin
      sts_sum_q <= sts_sum_q + dly_now_ext;
      if (sts_cnt_q != {NVU_CFO_CNT_W{1'b1}}) sts_cnt_q <= sts_cnt_q + 1'b1;
    end
  end

  // ==========================================================================
  // Sums of the last symbols, for their SFD weights
  // ==========================================================================
  // Entry 0 holds the symbol that started last. The entries stop moving with
  // the confirm, so they line up with the history that nvu_sfd takes then.
  reg sym_q;
  reg ring_run_q;
  reg signed [SYM_SUM_W-1:0] ring_sum[0:NVU_SFD_MAX-1];
  reg [NVU_CFO_SYM_CNT_W-1:0] ring_cnt[0:NVU_SFD_MAX-1];
  reg [SYM_ST_W-1:0] ring_time[0:NVU_SFD_MAX-1];
  reg signed [SYM_SK_W-1:0] ring_slips[0:NVU_SFD_MAX-1];

  wire signed [SYM_SUM_W-1:0] dly_sym_ext = {
    {(SYM_SUM_W - NVU_CFO_VAL_W) {dly_res_q[NVU_CFO_VAL_W-1]}}, dly_res_q
  };
  wire [SYM_ST_W-1:0] time_sym_ext = {{(SYM_ST_W - T_W) {1'b0}}, time_last};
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
      else if (sfd_confirm) ring_run_q <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < NVU_SFD_MAX; i = i + 1) begin
        ring_sum[i]   <= {SYM_SUM_W{1'b0}};
        ring_cnt[i]   <= {NVU_CFO_SYM_CNT_W{1'b0}};
        ring_time[i]  <= {SYM_ST_W{1'b0}};
        ring_slips[i] <= {SYM_SK_W{1'b0}};
      end
    end else if (res_begin || sfd_acc_start) begin
      for (i = 0; i < NVU_SFD_MAX; i = i + 1) begin
        ring_sum[i]   <= {SYM_SUM_W{1'b0}};
        ring_cnt[i]   <= {NVU_CFO_SYM_CNT_W{1'b0}};
        ring_time[i]  <= {SYM_ST_W{1'b0}};
        ring_slips[i] <= {SYM_SK_W{1'b0}};
      end
    end else if (ring_push) begin
      for (i = 1; i < NVU_SFD_MAX; i = i + 1) begin
        ring_sum[i]   <= ring_sum[i-1];
        ring_cnt[i]   <= ring_cnt[i-1];
        ring_time[i]  <= ring_time[i-1];
        ring_slips[i] <= ring_slips[i-1];
      end
      ring_sum[0]   <= pre_take ? dly_sym_ext : {SYM_SUM_W{1'b0}};
      ring_cnt[0]   <= {{(NVU_CFO_SYM_CNT_W - 1) {1'b0}}, pre_take};
      ring_time[0]  <= pre_take ? time_sym_ext : {SYM_ST_W{1'b0}};
      ring_slips[0] <= pre_take ? slips_sym_ext : {SYM_SK_W{1'b0}};
    end else if (pre_take) begin
      ring_sum[0]   <= ring_sum[0] + dly_sym_ext;
      ring_cnt[0]   <= ring_cnt[0] + 1'b1;
      ring_time[0]  <= ring_time[0] + time_sym_ext;
      ring_slips[0] <= ring_slips[0] + slips_sym_ext;
    end
  end

  // ==========================================================================
  // Range of the symbols that the SFD template holds
  // ==========================================================================
  // The template keeps the first 64 accumulated symbols, and slips are centred
  // on their range rather than on the range of a longer CIR accumulation.
  localparam [NVU_CFO_SYM_CNT_W-1:0] TPL_SYMS = NVU_SFD_TPL_MAX[NVU_CFO_SYM_CNT_W-1:0];

  reg [NVU_CFO_SYM_CNT_W-1:0] tpl_cnt_q;
  reg signed [NVU_CFO_VAL_W-1:0] tpl_lo_q;
  reg signed [NVU_CFO_VAL_W-1:0] tpl_hi_q;

  wire tpl_empty = (tpl_cnt_q == {NVU_CFO_SYM_CNT_W{1'b0}});
  wire tpl_new = sym_q & pre_take & (tpl_cnt_q != TPL_SYMS + 1'b1);
  wire tpl_take = pre_take & (tpl_new ? (tpl_cnt_q < TPL_SYMS) : (~tpl_empty & (tpl_cnt_q <= TPL_SYMS)));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tpl_cnt_q <= {NVU_CFO_SYM_CNT_W{1'b0}};
      tpl_lo_q  <= {NVU_CFO_VAL_W{1'b0}};
      tpl_hi_q  <= {NVU_CFO_VAL_W{1'b0}};
    end else if (res_begin || sfd_acc_start) begin
      tpl_cnt_q <= {NVU_CFO_SYM_CNT_W{1'b0}};
      tpl_lo_q  <= {NVU_CFO_VAL_W{1'b0}};
      tpl_hi_q  <= {NVU_CFO_VAL_W{1'b0}};
    end else begin
      if (tpl_new) tpl_cnt_q <= tpl_cnt_q + 1'b1;
      if (tpl_take && (tpl_empty || dly_res_q < tpl_lo_q)) tpl_lo_q <= dly_res_q;
      if (tpl_take && (tpl_empty || dly_res_q > tpl_hi_q)) tpl_hi_q <= dly_res_q;
    end
  end

  assign res_ref_low  = tpl_lo_q;
  assign res_ref_high = tpl_hi_q;

  // ==========================================================================
  // Weighted sum, one history entry per cycle
  // ==========================================================================
  // An SFD symbol of element 0 entered the CIR with weight 0 and one of -1
  // with weight -1, so the first is taken out once and the second twice.
  reg wt_busy_q;
  reg wt_done_q;
  reg [SYM_IDX_W-1:0] wt_idx_q;
  reg [NVU_SFD_MAX-1:0] wt_neg_q;
  reg [NVU_SFD_MAX-1:0] wt_zero_q;
  reg signed [NVU_CFO_SUM_W-1:0] wt_sum_q;
  reg signed [NVU_CFO_CNT_W:0] wt_cnt_q;

  wire signed [SYM_SUM_W-1:0] wt_entry = ring_sum[wt_idx_q];
  wire [NVU_CFO_SYM_CNT_W-1:0] wt_entry_cnt = ring_cnt[wt_idx_q];
  wire signed [NVU_CFO_SUM_W-1:0] wt_entry_ext = {
    {(NVU_CFO_SUM_W - SYM_SUM_W) {wt_entry[SYM_SUM_W-1]}}, wt_entry
  };
  wire signed [NVU_CFO_CNT_W:0] wt_entry_cnt_ext = {
    {(NVU_CFO_CNT_W + 1 - NVU_CFO_SYM_CNT_W) {1'b0}}, wt_entry_cnt
  };
  wire wt_neg = wt_neg_q[wt_idx_q];
  wire wt_zero = wt_zero_q[wt_idx_q];
  wire wt_last = wt_busy_q & (wt_idx_q == {SYM_IDX_W{1'b1}});
  wire [SYM_ST_W-1:0] wt_entry_time = ring_time[wt_idx_q];
  wire signed [SYM_SK_W-1:0] wt_entry_slips = ring_slips[wt_idx_q];
  wire signed [ST_W:0] wt_time_ext = {{(ST_W + 1 - SYM_ST_W) {1'b0}}, wt_entry_time};
  wire signed [SK_W:0] wt_slips_ext = {
    {(SK_W + 1 - SYM_SK_W) {wt_entry_slips[SYM_SK_W-1]}}, wt_entry_slips
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wt_busy_q <= 1'b0;
      wt_done_q <= 1'b0;
      wt_idx_q  <= {SYM_IDX_W{1'b0}};
      wt_neg_q  <= {NVU_SFD_MAX{1'b0}};
      wt_zero_q <= {NVU_SFD_MAX{1'b0}};
      wt_sum_q  <= {NVU_CFO_SUM_W{1'b0}};
      wt_cnt_q  <= {(NVU_CFO_CNT_W + 1) {1'b0}};
    end else if (res_begin || !res_active) begin
      wt_busy_q <= 1'b0;
      wt_done_q <= 1'b0;
    end else begin
      wt_done_q <= wt_last;
      if (sfd_acc_wt) begin
        wt_busy_q <= 1'b1;
        wt_idx_q  <= {SYM_IDX_W{1'b0}};
        wt_neg_q  <= sfd_acc_neg;
        wt_zero_q <= sfd_acc_zero;
        wt_sum_q  <= pre_sum_q;
        wt_cnt_q  <= {1'b0, pre_cnt_q};
      end else if (wt_busy_q) begin
        wt_idx_q <= wt_idx_q + 1'b1;
        if (wt_last) wt_busy_q <= 1'b0;
        if (wt_neg) begin
          wt_sum_q <= wt_sum_q - (wt_entry_ext <<< 1);
          wt_cnt_q <= wt_cnt_q - (wt_entry_cnt_ext <<< 1);
        end else if (wt_zero) begin
          wt_sum_q <= wt_sum_q - wt_entry_ext;
          wt_cnt_q <= wt_cnt_q - wt_entry_cnt_ext;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_pre_time  <= {(ST_W + 1) {1'b0}};
      res_pre_slips <= {(SK_W + 1) {1'b0}};
    end else if (res_begin) begin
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
  // Closing the preamble set, two cycles after the confirm
  // ==========================================================================
  reg [1:0] close_q;
  reg sts_req_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_q <= 2'b00;
    end else if (res_begin || !res_active) begin
      close_q <= 2'b00;
    end else begin
      close_q <= {close_q[0], sfd_confirm};
    end
  end

  wire close_pre = close_q[1];
  // The four fraction bits only carry into the rounded span
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [NVU_CFO_VAL_W:0] span_wide = {pre_max_q[NVU_CFO_VAL_W-1], pre_max_q}
                                          - {pre_min_q[NVU_CFO_VAL_W-1], pre_min_q} + 17'sd8;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NVU_CFO_VAL_W-4:0] span_round = span_wide[NVU_CFO_VAL_W:4];
  wire [NVU_CFO_SPAN_W-1:0] span_sat = (span_round > 13'd255) ? 8'd255 : span_round[NVU_CFO_SPAN_W-1:0];

  // ==========================================================================
  // Shift-and-subtract mean
  // ==========================================================================
  reg div_busy_q;
  reg div_sts_q;
  reg div_neg_q;
  reg div_sat_q;
  reg [NVU_CFO_DIV_STEP_W-1:0] div_step_q;
  reg [NVU_CFO_DIV_STEPS-1:0] div_num_q;
  reg [DIVISOR_W-1:0] div_den_q;
  reg [DIVISOR_W-1:0] div_rem_q;

  // A weight count at or below zero gives a zero mean, like an empty set
  wire wt_empty = wt_cnt_q[NVU_CFO_CNT_W] | (wt_cnt_q == {(NVU_CFO_CNT_W + 1) {1'b0}});
  wire div_go_pre = wt_done_q;
  wire div_go_sts = sts_req_q & ~div_busy_q & ~div_go_pre;
  wire div_go = div_go_pre | div_go_sts;
  wire [NVU_CFO_SUM_W-1:0] go_sum = ~div_go_pre ? sts_sum_q : wt_empty ? {NVU_CFO_SUM_W{1'b0}} : wt_sum_q;
  wire [NVU_CFO_CNT_W-1:0] go_cnt = ~div_go_pre ? sts_cnt_q :
                                    wt_empty ? {NVU_CFO_CNT_W{1'b0}} : wt_cnt_q[NVU_CFO_CNT_W-1:0];
  wire go_neg = go_sum[NVU_CFO_SUM_W-1];
  wire [NVU_CFO_SUM_W-1:0] go_mag = go_neg ? -go_sum : go_sum;
  wire [NVU_CFO_SUM_W-1:0] go_num = go_mag + {{(NVU_CFO_SUM_W - NVU_CFO_CNT_W - 3) {1'b0}}, go_cnt, 3'b000};
  wire [DIVISOR_W-1:0] go_den = {go_cnt, 4'b0000};

  // The quotient has at most 15 bits unless it saturates, so the division
  // starts with the dividend bits above them already in the remainder.
  wire [NVU_CFO_SUM_W-NVU_CFO_DIV_STEPS-1:0] go_head = go_num[NVU_CFO_SUM_W-1:NVU_CFO_DIV_STEPS];
  wire go_sat = ({{(DIVISOR_W - NVU_CFO_SUM_W + NVU_CFO_DIV_STEPS) {1'b0}}, go_head} >= go_den);

  wire [REM_W-1:0] rem_shift = {div_rem_q, div_num_q[NVU_CFO_DIV_STEPS-1]};
  wire [REM_W-1:0] den_ext = {1'b0, div_den_q};
  wire rem_ge = (rem_shift >= den_ext);
  // A remainder is always below the divisor, so its top bit is zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire [REM_W-1:0] rem_diff = rem_shift - den_ext;
  /* verilator lint_on UNUSEDSIGNAL */
  wire div_last = div_busy_q & (div_step_q == LAST_STEP);
  wire [NVU_CFO_DIV_STEPS-1:0] quot_next = {div_num_q[NVU_CFO_DIV_STEPS-2:0], rem_ge};
  wire [NVU_CFO_REP_W-1:0] quot_cut = div_sat_q ? {1'b0, {(NVU_CFO_REP_W - 1) {1'b1}}} : {1'b0, quot_next};
  wire [NVU_CFO_REP_W-1:0] quot_signed = div_neg_q ? -quot_cut : quot_cut;
  wire zero_count = (div_den_q == {DIVISOR_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sts_req_q <= 1'b0;
    end else if (res_begin || !res_active) begin
      sts_req_q <= 1'b0;
    end else if (sts_end_q) begin
      sts_req_q <= 1'b1;
    end else if (div_go_sts) begin
      sts_req_q <= 1'b0;
    end
  end

  // The quotient bits shift in behind the dividend bits, so one register holds both
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_busy_q <= 1'b0;
      div_sts_q  <= 1'b0;
      div_neg_q  <= 1'b0;
      div_sat_q  <= 1'b0;
      div_step_q <= {NVU_CFO_DIV_STEP_W{1'b0}};
      div_num_q  <= {NVU_CFO_DIV_STEPS{1'b0}};
      div_den_q  <= {DIVISOR_W{1'b0}};
      div_rem_q  <= {DIVISOR_W{1'b0}};
    end else if (res_begin || !res_active) begin
      div_busy_q <= 1'b0;
    end else if (div_go) begin
      div_busy_q <= 1'b1;
      div_sts_q <= div_go_sts;
      div_neg_q <= go_neg;
      div_sat_q <= go_sat;
      div_step_q <= {NVU_CFO_DIV_STEP_W{1'b0}};
      div_num_q <= go_num[NVU_CFO_DIV_STEPS-1:0];
      div_den_q <= go_den;
      div_rem_q  <= go_sat ? {DIVISOR_W{1'b0}} :
                    {{(DIVISOR_W - NVU_CFO_SUM_W + NVU_CFO_DIV_STEPS) {1'b0}}, go_head};
    end else if (div_busy_q) begin
      div_num_q  <= quot_next;
      div_rem_q  <= rem_ge ? rem_diff[DIVISOR_W-1:0] : rem_shift[DIVISOR_W-1:0];
      div_step_q <= div_step_q + 1'b1;
      if (div_last) div_busy_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Reports
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfo_res_mean  <= {NVU_CFO_REP_W{1'b0}};
      cfo_res_span  <= {NVU_CFO_SPAN_W{1'b0}};
      cfo_res_sts   <= {NVU_CFO_REP_W{1'b0}};
      cfo_res_valid <= 1'b0;
    end else if (res_begin) begin
      cfo_res_mean  <= {NVU_CFO_REP_W{1'b0}};
      cfo_res_span  <= {NVU_CFO_SPAN_W{1'b0}};
      cfo_res_sts   <= {NVU_CFO_REP_W{1'b0}};
      cfo_res_valid <= 1'b0;
    end else begin
      if (close_pre) begin
        cfo_res_span <= pre_first ? {NVU_CFO_SPAN_W{1'b0}} : span_sat;
      end
      if (div_last && res_active && !div_sts_q) begin
        cfo_res_mean  <= zero_count ? {NVU_CFO_REP_W{1'b0}} : quot_signed;
        cfo_res_valid <= 1'b1;
      end
      if (div_last && res_active && div_sts_q) begin
        cfo_res_sts <= zero_count ? {NVU_CFO_REP_W{1'b0}} : quot_signed;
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
    end else if (res_begin) begin
      sts_over_q <= 1'b0;
    end else if (sts_end_q) begin
      sts_over_q <= 1'b1;
    end
  end

  assign res_acc_over = cfo_res_valid & ((sts_segs == 3'd0) | sts_over_q);

  // ==========================================================================
  // Strobes for the time and slip sums
  // ==========================================================================
  wire run = res_active & ~res_begin;

  assign res_ref_take  = run & ref_hit;
  assign res_mark_take = run & ~sfd_commit & mark_hit;
  assign res_sts_clear = res_begin | sfd_confirm;
  assign res_sts_take  = sts_take;
  assign res_pre_count = wt_cnt_q;
  assign res_sts_count = sts_cnt_q;

endmodule
