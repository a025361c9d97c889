// ============================================================================
// nvu_cfo_mean.v : shift-and-subtract mean residual
// ============================================================================
module nvu_cfo_mean (
    clk,
    rst_n,
    mean_flush,
    mean_go,
    mean_sum,
    mean_count,
    mean_busy,
    mean_last,
    mean_value
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_cfo_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SUM_W = NVU_CFO_SUM_W;
  localparam integer CNT_W = NVU_CFO_CNT_W;
  localparam integer QUO_W = NVU_CFO_DIV_STEPS;
  localparam integer DIVISOR_W = CNT_W + 4;
  localparam integer REM_W = DIVISOR_W + 1;
  localparam integer STEP_BACK = QUO_W - 1;
  localparam [NVU_CFO_DIV_STEP_W-1:0] LAST_STEP = STEP_BACK[NVU_CFO_DIV_STEP_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire mean_flush;
  input wire mean_go;
  input wire [SUM_W-1:0] mean_sum;
  input wire [CNT_W-1:0] mean_count;
  output reg mean_busy;
  output wire mean_last;
  output wire [NVU_CFO_REP_W-1:0] mean_value;

  reg neg_q;
  reg sat_q;
  reg [NVU_CFO_DIV_STEP_W-1:0] step_q;
  reg [QUO_W-1:0] num_q;
  reg [DIVISOR_W-1:0] den_q;
  reg [DIVISOR_W-1:0] rem_q;

  // ==========================================================================
  // Dividend and divisor
  // ==========================================================================
  wire go_neg = mean_sum[SUM_W-1];
  wire [SUM_W-1:0] go_mag = go_neg ? -mean_sum : mean_sum;
  wire [SUM_W-1:0] go_num = go_mag + {{(SUM_W - CNT_W - 3) {1'b0}}, mean_count, 3'b000};
  wire [DIVISOR_W-1:0] go_den = {mean_count, 4'b0000};

  // The quotient has at most 15 bits unless it saturates, so the division
  // starts with the dividend bits above them already in the remainder.
  wire [SUM_W-QUO_W-1:0] go_head = go_num[SUM_W-1:QUO_W];
  wire go_sat = ({{(DIVISOR_W - SUM_W + QUO_W) {1'b0}}, go_head} >= go_den);

  // ==========================================================================
  // Steps
  // ==========================================================================
  wire [REM_W-1:0] rem_shift = {rem_q, num_q[QUO_W-1]};
  wire [REM_W-1:0] den_ext = {1'b0, den_q};
  wire rem_ge = (rem_shift >= den_ext);
  // A remainder is always below the divisor, so its top bit is zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire [REM_W-1:0] rem_diff = rem_shift - den_ext;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [QUO_W-1:0] quot_next = {num_q[QUO_W-2:0], rem_ge};
  wire [NVU_CFO_REP_W-1:0] quot_cut = sat_q ? {1'b0, {(NVU_CFO_REP_W - 1) {1'b1}}} : {1'b0, quot_next};
  wire [NVU_CFO_REP_W-1:0] quot_signed = neg_q ? -quot_cut : quot_cut;
  wire zero_count = (den_q == {DIVISOR_W{1'b0}});

  // The quotient bits shift in behind the dividend bits, so one register holds both
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mean_busy <= 1'b0;
      neg_q     <= 1'b0;
      sat_q     <= 1'b0;
      step_q    <= {NVU_CFO_DIV_STEP_W{1'b0}};
      num_q     <= {QUO_W{1'b0}};
      den_q     <= {DIVISOR_W{1'b0}};
      rem_q     <= {DIVISOR_W{1'b0}};
    end else if (mean_flush) begin
      mean_busy <= 1'b0;
    end else if (mean_go) begin
      mean_busy <= 1'b1;
      neg_q     <= go_neg;
      sat_q     <= go_sat;
      step_q    <= {NVU_CFO_DIV_STEP_W{1'b0}};
      num_q     <= go_num[QUO_W-1:0];
      den_q     <= go_den;
      rem_q     <= go_sat ? {DIVISOR_W{1'b0}} : {{(DIVISOR_W - SUM_W + QUO_W) {1'b0}}, go_head};
    end else if (mean_busy) begin
      num_q  <= quot_next;
      rem_q  <= rem_ge ? rem_diff[DIVISOR_W-1:0] : rem_shift[DIVISOR_W-1:0];
      step_q <= step_q + 1'b1;
      if (mean_last) mean_busy <= 1'b0;
    end
  end

  assign mean_last  = mean_busy & (step_q == LAST_STEP);
  assign mean_value = zero_count ? {NVU_CFO_REP_W{1'b0}} : quot_signed;

endmodule
