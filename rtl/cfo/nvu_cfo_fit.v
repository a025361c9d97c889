// ============================================================================
// nvu_cfo_fit.v : least-squares clock offset over the frame
// ============================================================================
module nvu_cfo_fit (
    clk,
    rst_n,
    fit_begin,
    fit_active,
    fit_flush,
    fit_close,
    fit_wait,
    cfo_res_valid,
    fit_scale,
    cfo_nco_word,
    cfo_nco_load,
    fit_take,
    fit_source,
    fit_angle,
    fit_weight_h,
    fit_weight_g,
    fit_done,
    fit_valid,
    fit_ppm,
    fit_load,
    fit_word
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_cfo_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer PROD_W = NVU_CFO_FIT_WIDE_W + 16;
  localparam integer REM_W = NVU_CFO_FIT_NUM_W + NVU_CFO_FIT_QSHIFT;
  localparam integer DIV_W = NVU_CFO_FIT_DEN_W + NVU_CFO_FIT_QUO_W;
  localparam integer FIFO_AW = 2;
  localparam integer WAIT_W = 7;
  localparam integer STEP_W = 5;
  localparam [NVU_CFO_FIT_STAMP_W-1:0] LAG = NVU_CFO_FIT_LAG[NVU_CFO_FIT_STAMP_W-1:0];
  localparam [WAIT_W-1:0] WAIT_LAST = NVU_CFO_FIT_WAIT[WAIT_W-1:0] - 1'b1;
  localparam [NVU_CFO_FIT_CNT_W-1:0] CNT_FULL = {NVU_CFO_FIT_CNT_W{1'b1}};
  localparam [NVU_CFO_FIT_CYC_W-1:0] CYC_FULL = {NVU_CFO_FIT_CYC_W{1'b1}};
  localparam [STEP_W-1:0] DIV_LAST = NVU_CFO_FIT_QUO_W[STEP_W-1:0] - 1'b1;

  localparam [2:0] ST_OPEN = 3'd0;
  localparam [2:0] ST_UPDATE = 3'd1;
  localparam [2:0] ST_FINISH = 3'd2;
  localparam [2:0] ST_DIVIDE = 3'd3;
  localparam [2:0] ST_PPM = 3'd4;
  localparam [2:0] ST_FREQ = 3'd5;
  localparam [2:0] ST_DONE = 3'd6;

  localparam [1:0] ACC_LOAD = 2'd0;
  localparam [1:0] ACC_ADD = 2'd1;
  localparam [1:0] ACC_SUB = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire fit_begin;
  input wire fit_active;
  input wire fit_flush;
  input wire fit_close;
  input wire fit_wait;
  input wire cfo_res_valid;
  input wire [NVU_CFO_SCALE_W-1:0] fit_scale;
  input wire [NVU_NCO_W-1:0] cfo_nco_word;
  input wire cfo_nco_load;
  input wire fit_take;
  input wire fit_source;
  input wire [NVU_CFO_ANG_W-1:0] fit_angle;
  input wire [NVU_CFO_FIT_WT_W-1:0] fit_weight_h;
  input wire [NVU_CFO_FIT_WT_W-1:0] fit_weight_g;
  output wire fit_done;
  output reg fit_valid;
  output reg [NVU_CFO_PPM_W-1:0] fit_ppm;
  output wire fit_load;
  output reg [NVU_NCO_W-1:0] fit_word;

  // ==========================================================================
  // Lagged NCO word
  // ==========================================================================
  // Each load reaches the lagged word NVU_CFO_FIT_LAG cycles later, which is
  // about when the samples that the next angle measures were derotated.
  reg [NVU_CFO_FIT_STAMP_W-1:0] stamp_q;
  reg [NVU_CFO_FIT_STAMP_W-1:0] fifo_stamp_q[0:NVU_CFO_FIT_FIFO-1];
  reg [NVU_NCO_W-1:0] fifo_word_q[0:NVU_CFO_FIT_FIFO-1];
  reg [FIFO_AW-1:0] fifo_rd_q;
  reg [FIFO_AW-1:0] fifo_wr_q;
  reg [FIFO_AW:0] fifo_cnt_q;
  reg [NVU_NCO_W-1:0] word_lag_q;

  wire fifo_pop = (fifo_cnt_q != {(FIFO_AW + 1) {1'b0}}) & (stamp_q == fifo_stamp_q[fifo_rd_q] + LAG);
  // Only the loads of a running frame are queued. The NCO_INIT load of a start
  // or re-arm never reaches W_d, because acq_detect sets W_d to the current word.
  wire fifo_push = cfo_nco_load & fit_active & (fifo_cnt_q != NVU_CFO_FIT_FIFO[FIFO_AW:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp_q <= {NVU_CFO_FIT_STAMP_W{1'b0}};
    end else begin
      stamp_q <= stamp_q + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (fifo_push) begin
      fifo_stamp_q[fifo_wr_q] <= stamp_q;
      fifo_word_q[fifo_wr_q]  <= cfo_nco_word;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_rd_q  <= {FIFO_AW{1'b0}};
      fifo_wr_q  <= {FIFO_AW{1'b0}};
      fifo_cnt_q <= {(FIFO_AW + 1) {1'b0}};
      word_lag_q <= {NVU_NCO_W{1'b0}};
    end else if (fit_begin) begin
      fifo_rd_q  <= {FIFO_AW{1'b0}};
      fifo_wr_q  <= {FIFO_AW{1'b0}};
      fifo_cnt_q <= {(FIFO_AW + 1) {1'b0}};
      word_lag_q <= cfo_nco_word;
    end else begin
      if (fifo_push) fifo_wr_q <= fifo_wr_q + 1'b1;
      if (fifo_pop) begin
        fifo_rd_q  <= fifo_rd_q + 1'b1;
        word_lag_q <= fifo_word_q[fifo_rd_q];
      end
      fifo_cnt_q <= fifo_cnt_q + {{FIFO_AW{1'b0}}, fifo_push} - {{FIFO_AW{1'b0}}, fifo_pop};
    end
  end

  // ==========================================================================
  // Phase and time since the first update
  // ==========================================================================
  reg [2:0] state_q;
  reg early_q;
  reg first_seen_q;
  reg [NVU_NCO_W-1:0] word_ref_q;
  reg signed [NVU_CFO_FIT_THETA_W-1:0] theta_q;
  reg [NVU_CFO_FIT_CYC_W-1:0] elapsed_q;

  // Time and phase keep running through the preamble finish
  wire open = (state_q == ST_OPEN) | (state_q == ST_UPDATE) | early_q;
  wire [NVU_NCO_W-1:0] word_step = word_lag_q - word_ref_q;
  wire signed [NVU_CFO_FIT_THETA_W-1:0] theta_step = {
    {(NVU_CFO_FIT_THETA_W - NVU_NCO_W - 3) {word_step[NVU_NCO_W-1]}}, word_step, 3'b000
  };

  // Sums of a full source take no more updates
  reg [NVU_CFO_FIT_CNT_W-1:0] cnt0_q;
  reg [NVU_CFO_FIT_CNT_W-1:0] cnt1_q;
  wire source_full = fit_source ? (cnt1_q == CNT_FULL) : (cnt0_q == CNT_FULL);
  wire accept = fit_take & (state_q == ST_OPEN) & ~source_full;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_seen_q <= 1'b0;
      word_ref_q   <= {NVU_NCO_W{1'b0}};
      theta_q      <= {NVU_CFO_FIT_THETA_W{1'b0}};
      elapsed_q    <= {NVU_CFO_FIT_CYC_W{1'b0}};
    end else if (fit_begin || fit_flush) begin
      first_seen_q <= 1'b0;
      theta_q      <= {NVU_CFO_FIT_THETA_W{1'b0}};
      elapsed_q    <= {NVU_CFO_FIT_CYC_W{1'b0}};
    end else if (accept && !first_seen_q) begin
      first_seen_q <= 1'b1;
      word_ref_q   <= word_lag_q;
      elapsed_q    <= {{(NVU_CFO_FIT_CYC_W - 1) {1'b0}}, 1'b1};
    end else if (first_seen_q && open) begin
      theta_q <= theta_q + theta_step;
      if (elapsed_q != CYC_FULL) elapsed_q <= elapsed_q + 1'b1;
    end
  end

  // ==========================================================================
  // Update registers
  // ==========================================================================
  reg source_q;
  reg signed [NVU_CFO_ANG_W-1:0] angle_q;
  reg [NVU_CFO_FIT_WT_W-1:0] weight_h_q;
  reg [NVU_CFO_FIT_WT_W-1:0] weight_g_q;
  reg [NVU_CFO_FIT_T_W-1:0] time_q;
  reg signed [NVU_CFO_FIT_PSI_W-1:0] psi_q;
  reg signed [NVU_CFO_FIT_PSI_W-1:0] alpha_q;

  wire [NVU_CFO_FIT_T_W-1:0] time_now = first_seen_q ? elapsed_q[NVU_CFO_FIT_CYC_W-1:4] : {NVU_CFO_FIT_T_W{1'b0}};
  wire [NVU_CFO_FIT_PSI_W-1:0] theta_now = first_seen_q ? theta_q[NVU_CFO_FIT_THETA_W-1:8] : {NVU_CFO_FIT_PSI_W{1'b0}};

  // ==========================================================================
  // Running sums
  // ==========================================================================
  reg [NVU_CFO_FIT_ST_W-1:0] sum_t0_q;
  reg [NVU_CFO_FIT_STT_W-1:0] sum_tt0_q;
  reg signed [NVU_CFO_FIT_SP_W-1:0] sum_p0_q;
  reg signed [NVU_CFO_FIT_STP_W-1:0] sum_tp0_q;
  reg [NVU_CFO_FIT_ST_W-1:0] sum_t1_q;
  reg [NVU_CFO_FIT_STT_W-1:0] sum_tt1_q;
  reg signed [NVU_CFO_FIT_SP_W-1:0] sum_p1_q;
  reg signed [NVU_CFO_FIT_STP_W-1:0] sum_tp1_q;

  // ==========================================================================
  // Shared multiplier, one operation per cycle
  // ==========================================================================
  reg [NVU_CFO_OP_W-1:0] op_q;
  reg [NVU_CFO_OP_W-1:0] use_q;
  reg [15:0] digit;
  reg signed [NVU_CFO_FIT_WIDE_W-1:0] wide;
  reg [1:0] acc_mode;
  reg acc_high;

  reg signed [NVU_CFO_FIT_WIDE_W-1:0] num0_q;
  reg signed [NVU_CFO_FIT_WIDE_W-1:0] num1_q;
  reg signed [NVU_CFO_FIT_WIDE_W-1:0] den0_q;
  reg signed [NVU_CFO_FIT_WIDE_W-1:0] den1_q;
  reg signed [NVU_CFO_FIT_WIDE_W-1:0] freq_q;

  wire [15:0] count0 = {{(16 - NVU_CFO_FIT_CNT_W) {1'b0}}, cnt0_q};
  wire [15:0] count1 = {{(16 - NVU_CFO_FIT_CNT_W) {1'b0}}, cnt1_q};
  wire [15:0] floor0 = (cnt0_q == {NVU_CFO_FIT_CNT_W{1'b0}}) ? 16'd1 : count0;
  wire [15:0] floor1 = (cnt1_q == {NVU_CFO_FIT_CNT_W{1'b0}}) ? 16'd1 : count1;
  wire [15:0] t0_low = sum_t0_q[15:0];
  wire [15:0] t0_high = {{(32 - NVU_CFO_FIT_ST_W) {1'b0}}, sum_t0_q[NVU_CFO_FIT_ST_W-1:16]};
  wire [15:0] t1_low = sum_t1_q[15:0];
  wire [15:0] t1_high = {{(32 - NVU_CFO_FIT_ST_W) {1'b0}}, sum_t1_q[NVU_CFO_FIT_ST_W-1:16]};

  function automatic signed [NVU_CFO_FIT_WIDE_W-1:0] widen_u;
    input [NVU_CFO_FIT_STT_W-1:0] value;
    begin
      widen_u = {{(NVU_CFO_FIT_WIDE_W - NVU_CFO_FIT_STT_W) {1'b0}}, value};
    end
  endfunction

  always @(*) begin
    digit    = 16'd0;
    wide     = {NVU_CFO_FIT_WIDE_W{1'b0}};
    acc_mode = ACC_LOAD;
    acc_high = 1'b0;
    case (op_q)
      NVU_CFO_OP_CORR: begin
        digit = weight_g_q;
        wide  = {{(NVU_CFO_FIT_WIDE_W - NVU_CFO_ANG_W) {angle_q[NVU_CFO_ANG_W-1]}}, angle_q};
      end
      NVU_CFO_OP_ALPHA: begin
        digit = weight_h_q;
        wide  = {{(NVU_CFO_FIT_WIDE_W - NVU_CFO_ANG_W) {angle_q[NVU_CFO_ANG_W-1]}}, angle_q};
      end
      NVU_CFO_OP_TT: begin
        digit = time_q;
        wide  = {{(NVU_CFO_FIT_WIDE_W - NVU_CFO_FIT_T_W) {1'b0}}, time_q};
      end
      NVU_CFO_OP_TP: begin
        digit = time_q;
        wide  = {{(NVU_CFO_FIT_WIDE_W - NVU_CFO_FIT_PSI_W) {psi_q[NVU_CFO_FIT_PSI_W-1]}}, psi_q};
      end

      // Centred sums of source 0
      NVU_CFO_OP_NUM0_TP: begin
        digit = count0;
        wide = {
          {(NVU_CFO_FIT_WIDE_W - NVU_CFO_FIT_STP_W) {sum_tp0_q[NVU_CFO_FIT_STP_W-1]}}, sum_tp0_q
        };
      end
      NVU_CFO_OP_NUM0_LOW: begin
        digit = t0_low;
        wide = {{(NVU_CFO_FIT_WIDE_W - NVU_CFO_FIT_SP_W) {sum_p0_q[NVU_CFO_FIT_SP_W-1]}}, sum_p0_q};
        acc_mode = ACC_SUB;
      end
      NVU_CFO_OP_NUM0_HIGH: begin
        digit = t0_high;
        wide = {{(NVU_CFO_FIT_WIDE_W - NVU_CFO_FIT_SP_W) {sum_p0_q[NVU_CFO_FIT_SP_W-1]}}, sum_p0_q};
        acc_mode = ACC_SUB;
        acc_high = 1'b1;
      end
      NVU_CFO_OP_DEN0_TT: begin
        digit = count0;
        wide  = widen_u(sum_tt0_q);
      end
      NVU_CFO_OP_DEN0_LOW: begin
        digit    = t0_low;
        wide     = widen_u({{(NVU_CFO_FIT_STT_W - NVU_CFO_FIT_ST_W) {1'b0}}, sum_t0_q});
        acc_mode = ACC_SUB;
      end
      NVU_CFO_OP_DEN0_HIGH: begin
        digit    = t0_high;
        wide     = widen_u({{(NVU_CFO_FIT_STT_W - NVU_CFO_FIT_ST_W) {1'b0}}, sum_t0_q});
        acc_mode = ACC_SUB;
        acc_high = 1'b1;
      end

      // Centred sums of source 1
      NVU_CFO_OP_NUM1_TP: begin
        digit = count1;
        wide = {
          {(NVU_CFO_FIT_WIDE_W - NVU_CFO_FIT_STP_W) {sum_tp1_q[NVU_CFO_FIT_STP_W-1]}}, sum_tp1_q
        };
      end
      NVU_CFO_OP_NUM1_LOW: begin
        digit = t1_low;
        wide = {{(NVU_CFO_FIT_WIDE_W - NVU_CFO_FIT_SP_W) {sum_p1_q[NVU_CFO_FIT_SP_W-1]}}, sum_p1_q};
        acc_mode = ACC_SUB;
      end
      NVU_CFO_OP_NUM1_HIGH: begin
        digit = t1_high;
        wide = {{(NVU_CFO_FIT_WIDE_W - NVU_CFO_FIT_SP_W) {sum_p1_q[NVU_CFO_FIT_SP_W-1]}}, sum_p1_q};
        acc_mode = ACC_SUB;
        acc_high = 1'b1;
      end
      NVU_CFO_OP_DEN1_TT: begin
        digit = count1;
        wide  = widen_u(sum_tt1_q);
      end
      NVU_CFO_OP_DEN1_LOW: begin
        digit    = t1_low;
        wide     = widen_u({{(NVU_CFO_FIT_STT_W - NVU_CFO_FIT_ST_W) {1'b0}}, sum_t1_q});
        acc_mode = ACC_SUB;
      end
      NVU_CFO_OP_DEN1_HIGH: begin
        digit    = t1_high;
        wide     = widen_u({{(NVU_CFO_FIT_STT_W - NVU_CFO_FIT_ST_W) {1'b0}}, sum_t1_q});
        acc_mode = ACC_SUB;
        acc_high = 1'b1;
      end

      // Pooled over the sources
      NVU_CFO_OP_POOL_NUM0: begin
        digit = floor1;
        wide  = num0_q;
      end
      NVU_CFO_OP_POOL_NUM1: begin
        digit    = floor0;
        wide     = num1_q;
        acc_mode = ACC_ADD;
      end
      NVU_CFO_OP_POOL_DEN0: begin
        digit = floor1;
        wide  = den0_q;
      end
      NVU_CFO_OP_POOL_DEN1: begin
        digit    = floor0;
        wide     = den1_q;
        acc_mode = ACC_ADD;
      end
      NVU_CFO_OP_PPM: begin
        digit = fit_scale;
        wide  = freq_q;
      end
      default: begin
        digit = 16'd0;
      end
    endcase
  end

  reg signed [PROD_W-1:0] prod_q;
  reg [1:0] mode_q;
  reg high_q;
  reg signed [NVU_CFO_FIT_ACC_W-1:0] acc_q;

  always @(posedge clk) begin
    prod_q <= $signed({1'b0, digit}) * wide;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      use_q  <= NVU_CFO_OP_NONE;
      mode_q <= ACC_LOAD;
      high_q <= 1'b0;
    end else begin
      use_q  <= (fit_begin || fit_flush) ? NVU_CFO_OP_NONE : op_q;
      mode_q <= acc_mode;
      high_q <= acc_high;
    end
  end

  wire signed [NVU_CFO_FIT_ACC_W-1:0] prod_ext = {
    {(NVU_CFO_FIT_ACC_W - PROD_W) {prod_q[PROD_W-1]}}, prod_q
  };
  wire signed [NVU_CFO_FIT_ACC_W-1:0] prod_term = high_q ? (prod_ext <<< 16) : prod_ext;
  wire signed [NVU_CFO_FIT_ACC_W-1:0] acc_next = (mode_q == ACC_ADD) ? acc_q + prod_term :
                                                 (mode_q == ACC_SUB) ? acc_q - prod_term : prod_term;
  // The update products fit the phase width after the weight shift
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PROD_W-1:0] prod_weighted = prod_q >>> NVU_CFO_FIT_WT_SHIFT;
  wire signed [NVU_CFO_FIT_ACC_W-1:0] ppm_wide = acc_next >>> NVU_CFO_FIT_PPM_SHIFT;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [NVU_CFO_FIT_PSI_W-1:0] weighted = prod_weighted[NVU_CFO_FIT_PSI_W-1:0];

  always @(posedge clk) begin
    acc_q <= acc_next;
  end

  // ==========================================================================
  // Divider, one quotient bit per cycle
  // ==========================================================================
  reg signed [NVU_CFO_FIT_NUM_W-1:0] num_q;
  reg [NVU_CFO_FIT_DEN_W-1:0] den_q;
  reg [REM_W-1:0] rem_q;
  reg [DIV_W-1:0] div_q;
  reg [NVU_CFO_FIT_QUO_W-1:0] quo_q;
  reg [STEP_W-1:0] step_q;
  reg neg_q;

  wire [NVU_CFO_FIT_NUM_W-1:0] num_mag = num_q[NVU_CFO_FIT_NUM_W-1] ? -num_q : num_q;
  wire [REM_W-1:0] dividend = {num_mag, {NVU_CFO_FIT_QSHIFT{1'b0}}};
  wire [DIV_W:0] top_div = {1'b0, den_q, {NVU_CFO_FIT_QUO_W{1'b0}}};
  wire overflow = ({{(DIV_W + 1 - REM_W) {1'b0}}, dividend} >= top_div);
  wire [DIV_W-1:0] rem_wide = {{(DIV_W - REM_W) {1'b0}}, rem_q};
  wire rem_ge = (rem_wide >= div_q);
  // The remainder is below the shifted divisor after a subtraction
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DIV_W-1:0] rem_diff = rem_wide - div_q;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NVU_CFO_FIT_QUO_W-1:0] quo_next = {quo_q[NVU_CFO_FIT_QUO_W-2:0], rem_ge};
  wire signed [NVU_CFO_FIT_QUO_W+1:0] quo_signed = neg_q ? -$signed(
      {2'b00, quo_q}
  ) : $signed(
      {2'b00, quo_q}
  );
  wire signed [NVU_NCO_W-1:0] ref_signed = word_ref_q;

  // The fitted word is f rounded from 2^-8 LSB, modulo the word width
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NVU_NCO_W+7:0] freq_round = freq_q[NVU_NCO_W+7:0] + {{NVU_NCO_W{1'b0}}, 8'd128};
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Sequence
  // ==========================================================================
  reg [WAIT_W-1:0] wait_q;
  reg close_seen_q;
  reg early_seen_q;
  reg slope_q;
  reg ready_q;

  // Only an STS partial sum can still be in the CORDIC when the accumulations are over
  wire close_now = close_seen_q & (~fit_wait | (wait_q == WAIT_LAST)) & (state_q == ST_OPEN);

  // A frame with STS finishes once more when the preamble and SFD are over, for the fit load
  wire early_now = cfo_res_valid & fit_wait & ~early_seen_q & (state_q == ST_OPEN);

  // Result ready, the finish and its last product done
  wire ready = (state_q == ST_DONE) & (use_q == NVU_CFO_OP_NONE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= ready;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_seen_q <= 1'b0;
      wait_q       <= {WAIT_W{1'b0}};
    end else if (fit_begin || fit_flush) begin
      close_seen_q <= 1'b0;
      wait_q       <= {WAIT_W{1'b0}};
    end else begin
      if (fit_close) close_seen_q <= 1'b1;
      if (close_seen_q && wait_q != WAIT_LAST) wait_q <= wait_q + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= ST_OPEN;
      early_q      <= 1'b0;
      early_seen_q <= 1'b0;
      slope_q      <= 1'b0;
      op_q         <= NVU_CFO_OP_NONE;
      step_q       <= {STEP_W{1'b0}};
      cnt0_q       <= {NVU_CFO_FIT_CNT_W{1'b0}};
      cnt1_q       <= {NVU_CFO_FIT_CNT_W{1'b0}};
      sum_t0_q     <= {NVU_CFO_FIT_ST_W{1'b0}};
      sum_tt0_q    <= {NVU_CFO_FIT_STT_W{1'b0}};
      sum_p0_q     <= {NVU_CFO_FIT_SP_W{1'b0}};
      sum_tp0_q    <= {NVU_CFO_FIT_STP_W{1'b0}};
      sum_t1_q     <= {NVU_CFO_FIT_ST_W{1'b0}};
      sum_tt1_q    <= {NVU_CFO_FIT_STT_W{1'b0}};
      sum_p1_q     <= {NVU_CFO_FIT_SP_W{1'b0}};
      sum_tp1_q    <= {NVU_CFO_FIT_STP_W{1'b0}};
      source_q     <= 1'b0;
      angle_q      <= {NVU_CFO_ANG_W{1'b0}};
      weight_h_q   <= {NVU_CFO_FIT_WT_W{1'b0}};
      weight_g_q   <= {NVU_CFO_FIT_WT_W{1'b0}};
      time_q       <= {NVU_CFO_FIT_T_W{1'b0}};
      psi_q        <= {NVU_CFO_FIT_PSI_W{1'b0}};
      alpha_q      <= {NVU_CFO_FIT_PSI_W{1'b0}};
      num0_q       <= {NVU_CFO_FIT_WIDE_W{1'b0}};
      num1_q       <= {NVU_CFO_FIT_WIDE_W{1'b0}};
      den0_q       <= {NVU_CFO_FIT_WIDE_W{1'b0}};
      den1_q       <= {NVU_CFO_FIT_WIDE_W{1'b0}};
      freq_q       <= {NVU_CFO_FIT_WIDE_W{1'b0}};
      num_q        <= {NVU_CFO_FIT_NUM_W{1'b0}};
      den_q        <= {NVU_CFO_FIT_DEN_W{1'b0}};
      rem_q        <= {REM_W{1'b0}};
      div_q        <= {DIV_W{1'b0}};
      quo_q        <= {NVU_CFO_FIT_QUO_W{1'b0}};
      neg_q        <= 1'b0;
      fit_valid    <= 1'b0;
      fit_ppm      <= {NVU_CFO_PPM_W{1'b0}};
      fit_word     <= {NVU_NCO_W{1'b0}};
    end else if (fit_begin || fit_flush) begin
      state_q      <= ST_OPEN;
      early_q      <= 1'b0;
      early_seen_q <= 1'b0;
      slope_q      <= 1'b0;
      op_q         <= NVU_CFO_OP_NONE;
      cnt0_q       <= {NVU_CFO_FIT_CNT_W{1'b0}};
      cnt1_q       <= {NVU_CFO_FIT_CNT_W{1'b0}};
      sum_t0_q     <= {NVU_CFO_FIT_ST_W{1'b0}};
      sum_tt0_q    <= {NVU_CFO_FIT_STT_W{1'b0}};
      sum_p0_q     <= {NVU_CFO_FIT_SP_W{1'b0}};
      sum_tp0_q    <= {NVU_CFO_FIT_STP_W{1'b0}};
      sum_t1_q     <= {NVU_CFO_FIT_ST_W{1'b0}};
      sum_tt1_q    <= {NVU_CFO_FIT_STT_W{1'b0}};
      sum_p1_q     <= {NVU_CFO_FIT_SP_W{1'b0}};
      sum_tp1_q    <= {NVU_CFO_FIT_STP_W{1'b0}};
      alpha_q      <= {NVU_CFO_FIT_PSI_W{1'b0}};
      fit_valid    <= 1'b0;
    end else begin
      // Consume the product of the previous operation
      case (use_q)
        NVU_CFO_OP_CORR:  psi_q <= psi_q + alpha_q + weighted;
        NVU_CFO_OP_ALPHA: alpha_q <= alpha_q + weighted;
        NVU_CFO_OP_TT: begin
          if (source_q) sum_tt1_q <= sum_tt1_q + acc_next[NVU_CFO_FIT_STT_W-1:0];
          else sum_tt0_q <= sum_tt0_q + acc_next[NVU_CFO_FIT_STT_W-1:0];
        end
        NVU_CFO_OP_TP: begin
          if (source_q) begin
            sum_tp1_q <= sum_tp1_q + acc_next[NVU_CFO_FIT_STP_W-1:0];
            sum_t1_q  <= sum_t1_q + {{(NVU_CFO_FIT_ST_W - NVU_CFO_FIT_T_W) {1'b0}}, time_q};
            sum_p1_q  <= sum_p1_q + {{(NVU_CFO_FIT_SP_W - NVU_CFO_FIT_PSI_W) {psi_q[NVU_CFO_FIT_PSI_W-1]}}, psi_q};
            cnt1_q    <= cnt1_q + 1'b1;
          end else begin
            sum_tp0_q <= sum_tp0_q + acc_next[NVU_CFO_FIT_STP_W-1:0];
            sum_t0_q  <= sum_t0_q + {{(NVU_CFO_FIT_ST_W - NVU_CFO_FIT_T_W) {1'b0}}, time_q};
            sum_p0_q  <= sum_p0_q + {{(NVU_CFO_FIT_SP_W - NVU_CFO_FIT_PSI_W) {psi_q[NVU_CFO_FIT_PSI_W-1]}}, psi_q};
            cnt0_q    <= cnt0_q + 1'b1;
          end
        end
        NVU_CFO_OP_NUM0_HIGH: num0_q <= acc_next[NVU_CFO_FIT_WIDE_W-1:0];
        NVU_CFO_OP_DEN0_HIGH: den0_q <= acc_next[NVU_CFO_FIT_WIDE_W-1:0];
        NVU_CFO_OP_NUM1_HIGH: num1_q <= acc_next[NVU_CFO_FIT_WIDE_W-1:0];
        NVU_CFO_OP_DEN1_HIGH: den1_q <= acc_next[NVU_CFO_FIT_WIDE_W-1:0];
        NVU_CFO_OP_POOL_NUM1: num_q <= acc_next[NVU_CFO_FIT_NUM_W-1:0];
        NVU_CFO_OP_POOL_DEN1: den_q <= acc_next[NVU_CFO_FIT_DEN_W-1:0];
        NVU_CFO_OP_PPM: if (!early_q) begin
          fit_valid <= 1'b1;
          if (ppm_wide > $signed({{(NVU_CFO_FIT_ACC_W - NVU_CFO_PPM_W + 1) {1'b0}}, {(NVU_CFO_PPM_W - 1) {1'b1}}})) begin
            fit_ppm <= {1'b0, {(NVU_CFO_PPM_W - 1) {1'b1}}};
          end else if (ppm_wide < $signed({{(NVU_CFO_FIT_ACC_W - NVU_CFO_PPM_W + 1) {1'b1}}, {(NVU_CFO_PPM_W - 1) {1'b0}}})) begin
            fit_ppm <= {1'b1, {(NVU_CFO_PPM_W - 1) {1'b0}}};
          end else begin
            fit_ppm <= ppm_wide[NVU_CFO_PPM_W-1:0];
          end
        end
        default: ;
      endcase

      // Issue
      case (state_q)
        ST_OPEN: begin
          if (accept) begin
            state_q <= ST_UPDATE;
            op_q <= NVU_CFO_OP_CORR;
            source_q <= fit_source;
            angle_q <= fit_angle;
            weight_h_q <= fit_source ? {NVU_CFO_FIT_WT_W{1'b0}} : fit_weight_h;
            weight_g_q <= fit_source ? {NVU_CFO_FIT_WT_W{1'b0}} : fit_weight_g;
            time_q <= time_now;
            psi_q      <= theta_now + {{(NVU_CFO_FIT_PSI_W - NVU_CFO_ANG_W) {fit_angle[NVU_CFO_ANG_W-1]}}, fit_angle};
          end else if (close_now) begin
            state_q <= ST_FINISH;
            op_q    <= NVU_CFO_OP_NUM0_TP;
          end else if (early_now) begin
            state_q <= ST_FINISH;
            op_q    <= NVU_CFO_OP_NUM0_TP;
            early_q <= 1'b1;
            early_seen_q <= 1'b1;
          end
        end
        ST_UPDATE: begin
          if (op_q == NVU_CFO_OP_TP) begin
            state_q <= ST_OPEN;
            op_q    <= NVU_CFO_OP_NONE;
          end else begin
            op_q <= op_q + 1'b1;
          end
        end
        ST_FINISH: begin
          if (op_q == NVU_CFO_OP_POOL_DEN1) begin
            op_q <= NVU_CFO_OP_NONE;
          end else if (op_q != NVU_CFO_OP_NONE) begin
            op_q <= op_q + 1'b1;
          end else if (use_q == NVU_CFO_OP_NONE) begin
            // Fewer than two updates in every source leave no slope
            state_q <= ($signed(den_q) > 0) ? ST_DIVIDE : ST_DONE;
            slope_q <= ($signed(den_q) > 0);
            neg_q   <= num_q[NVU_CFO_FIT_NUM_W-1];
            rem_q   <= dividend;
            div_q   <= {1'b0, den_q, {(NVU_CFO_FIT_QUO_W - 1) {1'b0}}};
            quo_q   <= {NVU_CFO_FIT_QUO_W{1'b0}};
            step_q  <= {STEP_W{1'b0}};
            if (overflow && $signed(den_q) > 0) begin
              state_q <= ST_FREQ;
              quo_q   <= {NVU_CFO_FIT_QUO_W{1'b1}};
            end
          end
        end
        ST_DIVIDE: begin
          quo_q  <= quo_next;
          rem_q  <= rem_ge ? rem_diff[REM_W-1:0] : rem_q;
          div_q  <= div_q >> 1;
          step_q <= step_q + 1'b1;
          if (step_q == DIV_LAST) state_q <= ST_FREQ;
        end
        ST_FREQ: begin
          state_q <= ST_PPM;
          op_q <= NVU_CFO_OP_PPM;
          freq_q  <= {{(NVU_CFO_FIT_WIDE_W - NVU_NCO_W - 8) {ref_signed[NVU_NCO_W-1]}}, ref_signed, 8'd0}
                   + {{(NVU_CFO_FIT_WIDE_W - NVU_CFO_FIT_QUO_W - 2) {quo_signed[NVU_CFO_FIT_QUO_W+1]}}, quo_signed};
        end
        ST_PPM: begin
          op_q     <= NVU_CFO_OP_NONE;
          state_q  <= ST_DONE;
          fit_word <= freq_round[NVU_NCO_W+7:8];
        end
        ST_DONE: begin
          // The sums stay open after the preamble finish
          if (early_q && use_q == NVU_CFO_OP_NONE) begin
            state_q <= ST_OPEN;
            early_q <= 1'b0;
          end
        end
        default: state_q <= state_q;
      endcase
    end
  end

  assign fit_done = ready & ~early_q;
  assign fit_load = ready & ~ready_q & slope_q;

endmodule
