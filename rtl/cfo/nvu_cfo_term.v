// ============================================================================
// nvu_cfo_term.v : timestamp drift terms from the fitted slope
// ============================================================================
module nvu_cfo_term (
    clk,
    rst_n,
    term_begin,
    term_flush,
    fit_done,
    fit_valid,
    fit_ppm,
    res_rmarker,
    res_mean,
    res_sts,
    res_pre_count,
    res_sts_count,
    time_pre_sum,
    time_pre_slips,
    time_sts_sum,
    time_sts_slips,
    time_mark,
    time_mark_slips,
    time_mark_seen,
    cfo_drift_rx,
    cfo_drift_sts,
    cfo_drift_valid
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_cfo_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer N_W = NVU_CFO_CNT_W + 1;
  localparam integer T_W = NVU_CFO_CNT_W;
  localparam integer K_W = NVU_CFO_SLIP_CNT_W;
  localparam integer ST_W = NVU_CFO_DRIFT_ST_W;
  localparam integer SK_W = NVU_CFO_DRIFT_SK_W;
  localparam integer RATE_W = NVU_CFO_DRIFT_RATE_W;
  localparam integer A_W = NVU_CFO_DRIFT_A_W;
  localparam integer B_W = NVU_CFO_DRIFT_B_W;
  localparam integer X_W = NVU_CFO_DRIFT_X_W;
  localparam integer REP_W = NVU_CFO_REP_W;
  localparam integer DRIFT_W = NVU_TS_DRIFT_W;
  localparam integer QUO_W = NVU_CFO_DRIFT_STEPS;
  localparam integer FINE = NVU_CFO_DRIFT_FINE;
  localparam integer SUM_W = X_W + 1;
  localparam integer HEAD_W = SUM_W - FINE - QUO_W;
  localparam integer WIDE_W = REP_W + NVU_TS_XFRAC + 1;
  localparam integer STEP_W = 5;
  localparam [STEP_W-1:0] MUL_LAST = 5'd8;
  localparam [STEP_W-1:0] DIV_LAST = QUO_W[STEP_W-1:0] - 1'b1;
  localparam signed [WIDE_W-1:0] TERM_MAX = {{(WIDE_W - QUO_W) {1'b0}}, {QUO_W{1'b1}}};
  localparam signed [WIDE_W-1:0] TERM_MIN = -TERM_MAX;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_MUL = 3'd1;
  localparam [2:0] ST_LOAD = 3'd2;
  localparam [2:0] ST_DIV = 3'd3;
  localparam [2:0] ST_DONE = 3'd4;

  input wire clk;
  input wire rst_n;
  input wire term_begin;
  input wire term_flush;
  input wire fit_done;
  input wire fit_valid;
  input wire [NVU_CFO_PPM_W-1:0] fit_ppm;
  input wire [REP_W-1:0] res_rmarker;
  input wire [REP_W-1:0] res_mean;
  input wire [REP_W-1:0] res_sts;
  input wire [N_W-1:0] res_pre_count;
  input wire [NVU_CFO_CNT_W-1:0] res_sts_count;
  input wire [ST_W:0] time_pre_sum;
  input wire [SK_W:0] time_pre_slips;
  input wire [ST_W-1:0] time_sts_sum;
  input wire [SK_W-1:0] time_sts_slips;
  input wire [T_W-1:0] time_mark;
  input wire [K_W-1:0] time_mark_slips;
  input wire time_mark_seen;
  output reg [DRIFT_W-1:0] cfo_drift_rx;
  output reg [DRIFT_W-1:0] cfo_drift_sts;
  output reg cfo_drift_valid;

  reg [2:0] state_q;
  reg [STEP_W-1:0] step_q;
  reg sel_q;

  wire start = (state_q == ST_IDLE) & fit_done & time_mark_seen & ~cfo_drift_valid;

  // ==========================================================================
  // Fallback to the residuals of the loop word
  // ==========================================================================
  function automatic [DRIFT_W-1:0] sat_diff;
    input [REP_W-1:0] minuend;
    input [REP_W-1:0] subtrahend;
    reg signed [WIDE_W-1:0] diff;
    begin
      diff = ($signed({{(WIDE_W - REP_W) {minuend[REP_W-1]}}, minuend}) -
              $signed({{(WIDE_W - REP_W) {subtrahend[REP_W-1]}}, subtrahend})) <<< NVU_TS_XFRAC;
      if (diff > TERM_MAX) sat_diff = TERM_MAX[DRIFT_W-1:0];
      else if (diff < TERM_MIN) sat_diff = TERM_MIN[DRIFT_W-1:0];
      else sat_diff = diff[DRIFT_W-1:0];
    end
  endfunction

  // ==========================================================================
  // Shared multiplier, registered operands and product
  // ==========================================================================
  reg signed [RATE_W-1:0] mul_a_q;
  reg signed [A_W-1:0] mul_b_q;
  reg signed [X_W-1:0] prod_q;
  reg signed [RATE_W-1:0] rate_q;
  reg signed [A_W-1:0] pre_a_q;
  reg signed [B_W-1:0] pre_b_q;
  reg signed [A_W-1:0] sts_a_q;
  reg signed [B_W-1:0] sts_b_q;
  reg signed [X_W-1:0] pre_x_q;
  reg signed [X_W-1:0] sts_x_q;

  wire signed [RATE_W-1:0] pre_n_ext = {{(RATE_W - N_W) {res_pre_count[N_W-1]}}, res_pre_count};
  wire signed [RATE_W-1:0] sts_n_ext = {{(RATE_W - T_W) {1'b0}}, res_sts_count};
  wire signed [A_W-1:0] mark_ext = {{(A_W - T_W) {1'b0}}, time_mark};
  wire signed [A_W-1:0] mark_slips_ext = {{(A_W - K_W) {time_mark_slips[K_W-1]}}, time_mark_slips};
  wire signed [A_W-1:0] ppm_ext = {{(A_W - NVU_CFO_PPM_W) {fit_ppm[NVU_CFO_PPM_W-1]}}, fit_ppm};
  wire signed [RATE_W-1:0] drift_k = {{(RATE_W - 15) {1'b0}}, NVU_CFO_DRIFT_K};

  // The rate and differences keep only the bits that their ranges need
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [X_W-1:0] rate_wide = prod_q >>> NVU_CFO_DRIFT_SHIFT;
  wire signed [X_W-1:0] time_diff = prod_q - {{(X_W - ST_W - 1) {time_pre_sum[ST_W]}}, time_pre_sum};
  wire signed [X_W-1:0] slip_diff = prod_q - {{(X_W - SK_W - 1) {time_pre_slips[SK_W]}}, time_pre_slips};
  wire signed [X_W-1:0] sts_time_diff = prod_q - {{(X_W - ST_W) {1'b0}}, time_sts_sum};
  wire signed [X_W-1:0] sts_slip_diff = prod_q - {{(X_W - SK_W) {time_sts_slips[SK_W-1]}}, time_sts_slips};
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [X_W-1:0] pre_slip_step = {{(X_W - B_W) {pre_b_q[B_W-1]}}, pre_b_q} <<< NVU_CFO_DRIFT_SLIP;
  wire signed [X_W-1:0] sts_slip_step = {{(X_W - B_W) {sts_b_q[B_W-1]}}, sts_b_q} <<< NVU_CFO_DRIFT_SLIP;

  always @(posedge clk) begin
    prod_q <= mul_a_q * mul_b_q;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_a_q <= {RATE_W{1'b0}};
      mul_b_q <= {A_W{1'b0}};
      rate_q  <= {RATE_W{1'b0}};
      pre_a_q <= {A_W{1'b0}};
      pre_b_q <= {B_W{1'b0}};
      sts_a_q <= {A_W{1'b0}};
      sts_b_q <= {B_W{1'b0}};
      pre_x_q <= {X_W{1'b0}};
      sts_x_q <= {X_W{1'b0}};
    end else if (state_q == ST_MUL) begin

      // Operands, one product per step
      case (step_q)
        5'd0: begin
          mul_a_q <= drift_k;
          mul_b_q <= ppm_ext;
        end
        5'd1: begin
          mul_a_q <= pre_n_ext;
          mul_b_q <= mark_ext;
        end
        5'd2: begin
          mul_a_q <= pre_n_ext;
          mul_b_q <= mark_slips_ext;
        end
        5'd3: begin
          mul_a_q <= sts_n_ext;
          mul_b_q <= mark_ext;
        end
        5'd4: begin
          mul_a_q <= sts_n_ext;
          mul_b_q <= mark_slips_ext;
        end
        5'd5: begin
          mul_a_q <= rate_q;
          mul_b_q <= pre_a_q;
        end
        5'd6: begin
          mul_a_q <= rate_q;
          mul_b_q <= sts_a_q;
        end
        default: ;
      endcase

      // Products of two steps earlier
      case (step_q)
        5'd2: rate_q <= -rate_wide[RATE_W-1:0];
        5'd3: pre_a_q <= time_diff[A_W-1:0];
        5'd4: pre_b_q <= slip_diff[B_W-1:0];
        5'd5: sts_a_q <= sts_time_diff[A_W-1:0];
        5'd6: sts_b_q <= sts_slip_diff[B_W-1:0];
        5'd7: pre_x_q <= prod_q - pre_slip_step;
        5'd8: sts_x_q <= prod_q - sts_slip_step;
        default: ;
      endcase
    end
  end

  // ==========================================================================
  // Shift-and-subtract quotient
  // ==========================================================================
  reg [N_W-1:0] div_n_q;
  reg [N_W-1:0] div_rem_q;
  reg [QUO_W-1:0] div_bits_q;
  reg div_neg_q;
  reg div_sat_q;
  reg div_none_q;

  wire signed [X_W-1:0] load_x = sel_q ? sts_x_q : pre_x_q;
  wire [N_W-1:0] load_n = sel_q ? {1'b0, res_sts_count} : res_pre_count;
  wire load_none = sel_q ? (res_sts_count == {T_W{1'b0}}) :
                           (res_pre_count[N_W-1] | (res_pre_count == {N_W{1'b0}}));
  wire load_neg = load_x[X_W-1];
  wire [X_W-1:0] load_mag = load_neg ? -load_x : load_x;
  // A negative term is floored, so its magnitude is rounded up
  wire [SUM_W-1:0] load_up = ({{(SUM_W - N_W) {1'b0}}, load_n} << FINE) - 1'b1;
  // The 17 bits below the quotient only carry into it
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SUM_W-1:0] load_sum = {1'b0, load_mag} + (load_neg ? load_up : {SUM_W{1'b0}});
  /* verilator lint_on UNUSEDSIGNAL */
  wire [HEAD_W-1:0] load_head = load_sum[SUM_W-1-:HEAD_W];
  wire [QUO_W-1:0] load_bits = load_sum[FINE+:QUO_W];
  wire load_sat = (load_head >= {{(HEAD_W - N_W) {1'b0}}, load_n});

  wire [N_W:0] rem_shift = {div_rem_q, div_bits_q[QUO_W-1]};
  wire rem_ge = (rem_shift >= {1'b0, div_n_q});
  // The remainder stays below the divisor, so the top bit of the difference is zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire [N_W:0] rem_diff = rem_shift - {1'b0, div_n_q};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [QUO_W-1:0] bits_next = {div_bits_q[QUO_W-2:0], rem_ge};
  wire [DRIFT_W-1:0] quot_cut = div_sat_q ? {1'b0, {QUO_W{1'b1}}} : {1'b0, bits_next};
  wire [DRIFT_W-1:0] quot_term = div_none_q ? {DRIFT_W{1'b0}} : div_neg_q ? -quot_cut : quot_cut;
  wire div_last = (state_q == ST_DIV) & (step_q == DIV_LAST);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_n_q    <= {N_W{1'b0}};
      div_rem_q  <= {N_W{1'b0}};
      div_bits_q <= {QUO_W{1'b0}};
      div_neg_q  <= 1'b0;
      div_sat_q  <= 1'b0;
      div_none_q <= 1'b0;
    end else if (state_q == ST_LOAD) begin
      div_n_q    <= load_n;
      div_rem_q  <= load_sat ? {N_W{1'b0}} : load_head[N_W-1:0];
      div_bits_q <= load_bits;
      div_neg_q  <= load_neg;
      div_sat_q  <= load_sat;
      div_none_q <= load_none;
    end else if (state_q == ST_DIV) begin
      div_rem_q  <= rem_ge ? rem_diff[N_W-1:0] : rem_shift[N_W-1:0];
      div_bits_q <= bits_next;
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q         <= ST_IDLE;
      step_q          <= {STEP_W{1'b0}};
      sel_q           <= 1'b0;
      cfo_drift_rx    <= {DRIFT_W{1'b0}};
      cfo_drift_sts   <= {DRIFT_W{1'b0}};
      cfo_drift_valid <= 1'b0;
    end else if (term_begin) begin
      state_q         <= ST_IDLE;
      cfo_drift_rx    <= {DRIFT_W{1'b0}};
      cfo_drift_sts   <= {DRIFT_W{1'b0}};
      cfo_drift_valid <= 1'b0;
    end else if (term_flush) begin
      state_q <= ST_IDLE;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (start && fit_valid) begin
            state_q <= ST_MUL;
            step_q  <= {STEP_W{1'b0}};
          end else if (start) begin
            state_q         <= ST_DONE;
            cfo_drift_rx    <= sat_diff(res_rmarker, res_mean);
            cfo_drift_sts   <= sat_diff(res_rmarker, res_sts);
            cfo_drift_valid <= 1'b1;
          end
        end
        ST_MUL: begin
          step_q <= step_q + 1'b1;
          if (step_q == MUL_LAST) begin
            state_q <= ST_LOAD;
            sel_q   <= 1'b0;
          end
        end
        ST_LOAD: begin
          state_q <= ST_DIV;
          step_q  <= {STEP_W{1'b0}};
        end
        ST_DIV: begin
          step_q <= step_q + 1'b1;
          if (div_last && !sel_q) begin
            cfo_drift_rx <= quot_term;
            state_q      <= ST_LOAD;
            sel_q        <= 1'b1;
          end else if (div_last) begin
            cfo_drift_sts   <= quot_term;
            cfo_drift_valid <= 1'b1;
            state_q         <= ST_DONE;
          end
        end
        default: state_q <= state_q;
      endcase
    end
  end

endmodule
