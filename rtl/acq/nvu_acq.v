// ============================================================================
// nvu_acq.v : preamble acquisition, correlator and detector
// ============================================================================
module nvu_acq (
    clk,
    rst_n,
    rfe_i_0,
    rfe_q_0,
    rfe_valid_0,
    rfe_cyc_0,
    rfe_gain_step_0,
    rfe_gain_delta_0,
    rfe_i_1,
    rfe_q_1,
    rfe_valid_1,
    rfe_cyc_1,
    rfe_gain_step_1,
    rfe_gain_delta_1,
    cfg_chain,
    cfg_prf,
    cfg_code_len,
    cfg_acq_m,
    cfg_acq_cfar,
    host_code,
    seq_phase,
    seq_rx_start,
    seq_abort,
    acq_detect,
    acq_peak_time,
    acq_slot,
    acq_corr_i,
    acq_corr_q,
    acq_corr_valid,
    acq_corr_cyc,
    acq_noise
);

  // Shared constants, most of them used by other units
  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_regs.vh"
  `include "nvu_rfe_defs.vh"
  `include "nvu_acq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Longest code held, 2^k - 1, shorter only for reduced-size layout
  parameter integer LONG_CODE_LEN = NVU_ACQ_LC_LONG;

  // Four samples per correlator term at L = 4
  localparam integer TERMS = LONG_CODE_LEN + 1;
  localparam integer WIN_CYC = TERMS / 2;
  localparam integer WIN_SMP = WIN_CYC * NVU_LANES;
  localparam integer WIN_W = WIN_SMP * NVU_ACQ_Q_W;
  localparam integer CYC_Q_W = NVU_LANES * NVU_ACQ_Q_W;
  localparam integer REQ_W = NVU_SMP_W - NVU_ACQ_Q_SHIFT + 1;
  localparam [NVU_ACQ_RUN_W-1:0] RUN_FULL = WIN_CYC[NVU_ACQ_RUN_W-1:0];
  localparam [NVU_ACQ_RUN_W-1:0] RUN_SAT = RUN_FULL + 1'b1;
  localparam integer WIN_BACK_INT = WIN_CYC - 1;
  localparam [NVU_CYC_W-1:0] WIN_BACK = WIN_BACK_INT[NVU_CYC_W-1:0];
  localparam integer Q_MIN_INT = -NVU_ACQ_Q_MAX;
  localparam signed [REQ_W-1:0] Q_MAX = NVU_ACQ_Q_MAX[REQ_W-1:0];
  localparam signed [REQ_W-1:0] Q_MIN = Q_MIN_INT[REQ_W-1:0];
  localparam [NVU_SMP_W-1:0] Q_ROUND = 1 << (NVU_ACQ_Q_SHIFT - 1);

  input wire clk;
  input wire rst_n;
  input wire [NVU_LANES*NVU_SMP_W-1:0] rfe_i_0;
  input wire [NVU_LANES*NVU_SMP_W-1:0] rfe_q_0;
  input wire rfe_valid_0;
  input wire [NVU_CYC_W-1:0] rfe_cyc_0;
  input wire rfe_gain_step_0;
  input wire [NVU_GAIN_DELTA_W-1:0] rfe_gain_delta_0;
  input wire [NVU_LANES*NVU_SMP_W-1:0] rfe_i_1;
  input wire [NVU_LANES*NVU_SMP_W-1:0] rfe_q_1;
  input wire rfe_valid_1;
  input wire [NVU_CYC_W-1:0] rfe_cyc_1;
  input wire rfe_gain_step_1;
  input wire [NVU_GAIN_DELTA_W-1:0] rfe_gain_delta_1;
  input wire cfg_chain;
  input wire cfg_prf;
  input wire cfg_code_len;
  input wire [NVU_M_W-1:0] cfg_acq_m;
  input wire [NVU_ACQ_CFAR_W-1:0] cfg_acq_cfar;
  input wire [NVU_CODE_W-1:0] host_code;
  input wire [NVU_PHASE_W-1:0] seq_phase;
  input wire seq_rx_start;
  input wire seq_abort;
  output wire acq_detect;
  output wire [NVU_TIME_W-1:0] acq_peak_time;
  output wire [NVU_ACQ_SLOT_W-1:0] acq_slot;
  output wire [NVU_LANES*NVU_CORR_W-1:0] acq_corr_i;
  output wire [NVU_LANES*NVU_CORR_W-1:0] acq_corr_q;
  output wire acq_corr_valid;
  output wire [NVU_CYC_W-1:0] acq_corr_cyc;
  output wire [NVU_ACQ_NOISE_W-1:0] acq_noise;

  // ==========================================================================
  // Chain selection and requantization
  // ==========================================================================
  wire [NVU_LANES*NVU_SMP_W-1:0] sel_i = cfg_chain ? rfe_i_1 : rfe_i_0;
  wire [NVU_LANES*NVU_SMP_W-1:0] sel_q = cfg_chain ? rfe_q_1 : rfe_q_0;
  wire sel_valid = cfg_chain ? rfe_valid_1 : rfe_valid_0;
  wire [NVU_CYC_W-1:0] sel_cyc = cfg_chain ? rfe_cyc_1 : rfe_cyc_0;
  wire sel_step = cfg_chain ? rfe_gain_step_1 : rfe_gain_step_0;
  wire [NVU_GAIN_DELTA_W-1:0] sel_delta = cfg_chain ? rfe_gain_delta_1 : rfe_gain_delta_0;

  function [NVU_ACQ_Q_W-1:0] requant;
    input [NVU_SMP_W-1:0] value;
    // The bits below the shift only carry into the rounded value
    /* verilator lint_off UNUSEDSIGNAL */
    reg [NVU_SMP_W:0] biased;
    /* verilator lint_on UNUSEDSIGNAL */
    reg signed [REQ_W-1:0] shifted;
    begin
      biased  = {value[NVU_SMP_W-1], value} + {1'b0, Q_ROUND};
      shifted = biased[NVU_SMP_W:NVU_ACQ_Q_SHIFT];
      if (shifted > Q_MAX) begin
        requant = Q_MAX[NVU_ACQ_Q_W-1:0];
      end else if (shifted < Q_MIN) begin
        requant = Q_MIN[NVU_ACQ_Q_W-1:0];
      end else begin
        requant = shifted[NVU_ACQ_Q_W-1:0];
      end
    end
  endfunction

  reg [CYC_Q_W-1:0] q_i_next;
  reg [CYC_Q_W-1:0] q_q_next;
  integer k;

  always @(*) begin
    for (k = 0; k < NVU_LANES; k = k + 1) begin
      q_i_next[k*NVU_ACQ_Q_W+:NVU_ACQ_Q_W] = requant(sel_i[k*NVU_SMP_W+:NVU_SMP_W]);
      q_q_next[k*NVU_ACQ_Q_W+:NVU_ACQ_Q_W] = requant(sel_q[k*NVU_SMP_W+:NVU_SMP_W]);
    end
  end

  // ==========================================================================
  // Sample window, newest cycle on top
  // ==========================================================================
  reg [WIN_W-1:0] win_i;
  reg [WIN_W-1:0] win_q;
  reg [NVU_CYC_W-1:0] cyc_s0;
  reg [NVU_ACQ_RUN_W-1:0] run_len;
  reg step_s0;
  reg [NVU_GAIN_DELTA_W-1:0] delta_s0;

  always @(posedge clk) begin
    win_i  <= {q_i_next, win_i[WIN_W-1:CYC_Q_W]};
    win_q  <= {q_q_next, win_q[WIN_W-1:CYC_Q_W]};
    cyc_s0 <= sel_cyc;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_len  <= {NVU_ACQ_RUN_W{1'b0}};
      step_s0  <= 1'b0;
      delta_s0 <= {NVU_GAIN_DELTA_W{1'b0}};
    end else begin
      if (!sel_valid || seq_abort) begin
        run_len <= {NVU_ACQ_RUN_W{1'b0}};
      end else if (run_len != RUN_SAT) begin
        run_len <= run_len + 1'b1;
      end
      step_s0  <= sel_step;
      delta_s0 <= sel_step ? sel_delta : {NVU_GAIN_DELTA_W{1'b0}};
    end
  end

  // ==========================================================================
  // Code, decoded once per cycle
  // ==========================================================================
  reg [TERMS-1:0] code_pos;
  reg [TERMS-1:0] code_neg;

  genvar element;
  generate
    for (element = 0; element < TERMS; element = element + 1) begin : g_code
      wire in_code = (element < LONG_CODE_LEN) && (cfg_code_len || (element < NVU_ACQ_LC_SHORT));
      wire [1:0] symbol = host_code[2*element+:2];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          code_pos[element] <= 1'b0;
          code_neg[element] <= 1'b0;
        end else begin
          code_pos[element] <= in_code && (symbol == NVU_TERN_POS);
          code_neg[element] <= in_code && (symbol == NVU_TERN_NEG);
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Correlator trees
  // ==========================================================================
  wire [NVU_LANES*NVU_ACQ_SUM_W-1:0] corr_i;
  wire [NVU_LANES*NVU_ACQ_SUM_W-1:0] corr_q;

  genvar lane;
  generate
    for (lane = 0; lane < NVU_LANES; lane = lane + 1) begin : g_lane
      nvu_acq_tree #(
          .LANE   (lane),
          .TERMS  (TERMS),
          .WIN_CYC(WIN_CYC)
      ) u_tree_i (
          .clk        (clk),
          .spread_two (cfg_prf),
          .code_pos   (code_pos),
          .code_neg   (code_neg),
          .window     (win_i),
          .tree_sum_s4(corr_i[lane*NVU_ACQ_SUM_W+:NVU_ACQ_SUM_W])
      );

      nvu_acq_tree #(
          .LANE   (lane),
          .TERMS  (TERMS),
          .WIN_CYC(WIN_CYC)
      ) u_tree_q (
          .clk        (clk),
          .spread_two (cfg_prf),
          .code_pos   (code_pos),
          .code_neg   (code_neg),
          .window     (win_q),
          .tree_sum_s4(corr_q[lane*NVU_ACQ_SUM_W+:NVU_ACQ_SUM_W])
      );

      assign acq_corr_i[lane*NVU_CORR_W+:NVU_CORR_W] = corr_i[lane*NVU_ACQ_SUM_W+:NVU_ACQ_SUM_W];
      assign acq_corr_q[lane*NVU_CORR_W+:NVU_CORR_W] = corr_q[lane*NVU_ACQ_SUM_W+:NVU_ACQ_SUM_W];
    end
  endgenerate

  // Tag, valid and first flag follow the tree
  reg [NVU_ACQ_TREE_LAT*NVU_CYC_W-1:0] cyc_pipe;
  reg [NVU_ACQ_TREE_LAT-1:0] valid_pipe;
  reg [NVU_ACQ_TREE_LAT-1:0] first_pipe;

  always @(posedge clk) begin
    cyc_pipe <= {cyc_pipe[(NVU_ACQ_TREE_LAT-1)*NVU_CYC_W-1:0], cyc_s0 - WIN_BACK};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= {NVU_ACQ_TREE_LAT{1'b0}};
      first_pipe <= {NVU_ACQ_TREE_LAT{1'b0}};
    end else begin
      valid_pipe <= {valid_pipe[NVU_ACQ_TREE_LAT-2:0], run_len >= RUN_FULL};
      first_pipe <= {first_pipe[NVU_ACQ_TREE_LAT-2:0], run_len == RUN_FULL};
    end
  end

  assign acq_corr_cyc   = cyc_pipe[(NVU_ACQ_TREE_LAT-1)*NVU_CYC_W+:NVU_CYC_W];
  assign acq_corr_valid = valid_pipe[NVU_ACQ_TREE_LAT-1];

  // ==========================================================================
  // Statistics and detection
  // ==========================================================================
  wire res_end;
  wire res_dirty;
  wire [NVU_ACQ_STAT_W-1:0] res_peak;
  wire [NVU_ACQ_SLOT_W-1:0] res_slot;
  wire [NVU_TIME_W-1:0] res_time;
  wire [NVU_ACQ_NOISE_W-1:0] res_sum;
  wire res_rescale;
  wire [NVU_GAIN_DELTA_W-1:0] res_delta;
  wire res_first;

  nvu_acq_stat #(
      .LONG_CODE_LEN(LONG_CODE_LEN)
  ) u_stat (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_prf     (cfg_prf),
      .cfg_code_len(cfg_code_len),
      .cfg_acq_m   (cfg_acq_m),
      .corr_i      (corr_i),
      .corr_q      (corr_q),
      .corr_valid  (acq_corr_valid),
      .corr_first  (first_pipe[NVU_ACQ_TREE_LAT-1]),
      .corr_cyc    (acq_corr_cyc),
      .step_in     (step_s0),
      .delta_in    (delta_s0),
      .res_end     (res_end),
      .res_dirty   (res_dirty),
      .res_peak    (res_peak),
      .res_slot    (res_slot),
      .res_time    (res_time),
      .res_sum     (res_sum),
      .res_rescale (res_rescale),
      .res_delta   (res_delta),
      .res_first   (res_first)
  );

  nvu_acq_det #(
      .LONG_CODE_LEN(LONG_CODE_LEN)
  ) u_det (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_prf      (cfg_prf),
      .cfg_code_len (cfg_code_len),
      .cfg_acq_m    (cfg_acq_m),
      .cfg_acq_cfar (cfg_acq_cfar),
      .seq_phase    (seq_phase),
      .seq_rx_start (seq_rx_start),
      .seq_abort    (seq_abort),
      .res_end      (res_end),
      .res_dirty    (res_dirty),
      .res_peak     (res_peak),
      .res_slot     (res_slot),
      .res_time     (res_time),
      .res_sum      (res_sum),
      .res_rescale  (res_rescale),
      .res_delta    (res_delta),
      .res_first    (res_first),
      .acq_detect   (acq_detect),
      .acq_peak_time(acq_peak_time),
      .acq_slot     (acq_slot),
      .acq_noise    (acq_noise)
  );

endmodule
