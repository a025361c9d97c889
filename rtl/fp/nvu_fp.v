// ============================================================================
// nvu_fp.v : first-path unit, tap resolution
// ============================================================================
module nvu_fp (
    clk,
    rst_n,
    seq_abort,
    seq_phase,
    cir_dsp_valid,
    cir_dsp_tap,
    cir_dsp_i,
    cir_dsp_q,
    cir_dsp_done,
    cir_dsp_buf,
    cir_acc_count,
    cfg_chain,
    cfg_cir_peak,
    cfg_fp_noise,
    cfg_fp_peak,
    fp_done,
    fp_index,
    fp_amp,
    fp_peak,
    fp_noise,
    fp_acc_count
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_fp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire seq_abort;
  // Broadcast to every unit, this one keys on seq_abort alone
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [NVU_PHASE_W-1:0] seq_phase;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [NVU_CHAINS-1:0] cir_dsp_valid;
  input wire [NVU_CHAINS*NVU_TAP_W-1:0] cir_dsp_tap;
  input wire [NVU_CHAINS*NVU_CIR_W-1:0] cir_dsp_i;
  input wire [NVU_CHAINS*NVU_CIR_W-1:0] cir_dsp_q;
  input wire [NVU_CHAINS-1:0] cir_dsp_done;
  // Read by the bound checker only, nvu_cir publishes this buffer on fp_done
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [NVU_CHAINS-1:0] cir_dsp_buf;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [NVU_ACCCNT_W-1:0] cir_acc_count;
  input wire cfg_chain;
  input wire [NVU_TAP_W-1:0] cfg_cir_peak;
  input wire [NVU_FP_CFG_W-1:0] cfg_fp_noise;
  input wire [NVU_FP_CFG_W-1:0] cfg_fp_peak;
  output wire fp_done;
  output wire [NVU_FP_INDEX_W-1:0] fp_index;
  output wire [NVU_FP_MAG_W-1:0] fp_amp;
  output wire [NVU_FP_MAG_W-1:0] fp_peak;
  output wire [NVU_FP_MAG_W-1:0] fp_noise;
  output wire [NVU_ACCCNT_W-1:0] fp_acc_count;

  // ==========================================================================
  // Window and noise taps
  // ==========================================================================
  localparam signed [NVU_FP_POS_W-1:0] WIN_PRE = NVU_FP_WIN_PRE;
  localparam signed [NVU_FP_POS_W-1:0] NOISE_CAP = 1 << NVU_FP_NLOG_MAX;

  wire signed [NVU_FP_POS_W-1:0] peak_pos;

  assign peak_pos = {{(NVU_FP_POS_W - NVU_TAP_W) {1'b0}}, cfg_cir_peak};

  reg signed [ NVU_FP_POS_W-1:0] win_start_q;
  reg signed [ NVU_FP_POS_W-1:0] noise_start_q;
  reg        [NVU_FP_NLOG_W-1:0] noise_log2_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_start_q <= {NVU_FP_POS_W{1'b0}};
    end else begin
      win_start_q <= peak_pos - WIN_PRE;
    end
  end

  // Noise count, the largest power of two up to the window start, at most 128
  wire                        noise_none;
  wire    [NVU_FP_NLOG_MAX:0] noise_span;
  reg     [NVU_FP_NLOG_W-1:0] noise_log2;
  integer                     span_bit;

  assign noise_none = (win_start_q <= 0);
  assign noise_span = (win_start_q >= NOISE_CAP) ? NOISE_CAP[NVU_FP_NLOG_MAX:0] :
      win_start_q[NVU_FP_NLOG_MAX:0];

  always @(*) begin
    noise_log2 = {NVU_FP_NLOG_W{1'b0}};
    for (span_bit = 1; span_bit <= NVU_FP_NLOG_MAX; span_bit = span_bit + 1) begin
      if (noise_span[span_bit]) begin
        noise_log2 = span_bit[NVU_FP_NLOG_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      noise_start_q <= {NVU_FP_POS_W{1'b0}};
      noise_log2_q  <= {NVU_FP_NLOG_W{1'b0}};
    end else begin
      noise_log2_q <= noise_log2;
      if (noise_none) begin
        noise_start_q <= win_start_q;
      end else begin
        noise_start_q <= win_start_q - ({{(NVU_FP_POS_W - 1) {1'b0}}, 1'b1} << noise_log2);
      end
    end
  end

  // ==========================================================================
  // Chain streams
  // ==========================================================================
  wire [                 NVU_CHAINS-1:0] chain_done;
  wire [    NVU_CHAINS*NVU_FP_MAG_W-1:0] chain_peak;
  wire [       NVU_CHAINS*NVU_TAP_W-1:0] chain_peak_tap;
  wire [   NVU_CHAINS*NVU_FP_NSUM_W-1:0] chain_noise_sum;
  wire [NVU_CHAINS*NVU_FP_WIN_MAG_W-1:0] chain_win;

  genvar chain;

  generate
    for (chain = 0; chain < NVU_CHAINS; chain = chain + 1) begin : g_chain
      nvu_fp_chain u_chain (
          .clk            (clk),
          .rst_n          (rst_n),
          .flush          (seq_abort),
          .dsp_valid      (cir_dsp_valid[chain]),
          .dsp_tap        (cir_dsp_tap[chain*NVU_TAP_W+:NVU_TAP_W]),
          .dsp_i          (cir_dsp_i[chain*NVU_CIR_W+:NVU_CIR_W]),
          .dsp_q          (cir_dsp_q[chain*NVU_CIR_W+:NVU_CIR_W]),
          .dsp_done       (cir_dsp_done[chain]),
          .win_start      (win_start_q),
          .noise_start    (noise_start_q),
          .chain_done     (chain_done[chain]),
          .chain_peak     (chain_peak[chain*NVU_FP_MAG_W+:NVU_FP_MAG_W]),
          .chain_peak_tap (chain_peak_tap[chain*NVU_TAP_W+:NVU_TAP_W]),
          .chain_noise_sum(chain_noise_sum[chain*NVU_FP_NSUM_W+:NVU_FP_NSUM_W]),
          .chain_win      (chain_win[chain*NVU_FP_WIN_MAG_W+:NVU_FP_WIN_MAG_W])
      );
    end
  endgenerate

  // ==========================================================================
  // Despread pair
  // ==========================================================================
  reg  [NVU_CHAINS-1:0] chain_fin;
  wire [NVU_CHAINS-1:0] chain_fin_next;
  wire                  search_start;

  assign chain_fin_next = chain_fin | chain_done;
  assign search_start   = (&chain_fin_next) & ~seq_abort;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_fin <= {NVU_CHAINS{1'b0}};
    end else if (search_start || seq_abort) begin
      chain_fin <= {NVU_CHAINS{1'b0}};
    end else begin
      chain_fin <= chain_fin_next;
    end
  end

  // ==========================================================================
  // Search
  // ==========================================================================
  nvu_fp_search u_search (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (seq_abort),
      .start          (search_start),
      .cfg_chain      (cfg_chain),
      .cfg_fp_noise   (cfg_fp_noise),
      .cfg_fp_peak    (cfg_fp_peak),
      .win_start      (win_start_q),
      .noise_log2     (noise_log2_q),
      .acc_count      (cir_acc_count),
      .chain_peak     (chain_peak),
      .chain_peak_tap (chain_peak_tap),
      .chain_noise_sum(chain_noise_sum),
      .chain_win      (chain_win),
      .fp_done        (fp_done),
      .fp_index       (fp_index),
      .fp_amp         (fp_amp),
      .fp_peak        (fp_peak),
      .fp_noise       (fp_noise),
      .fp_acc_count   (fp_acc_count)
  );

endmodule
