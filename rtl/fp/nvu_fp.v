// ============================================================================
// nvu_fp.v : first path, PDoA and STS agreement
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
    sfd_acc_count,
    sts_done,
    sts_cir_i,
    sts_cir_q,
    cfo_res_span,
    cfo_res_mean,
    cfo_res_sts,
    cfg_chain,
    cfg_cir_peak,
    cfg_fp_noise,
    cfg_fp_peak,
    cfg_sts_segs,
    cfg_sts_offset,
    cfg_sts_margin,
    cfg_sts_pnr,
    fp_sts_rd,
    fp_sts_addr,
    fp_done,
    fp_index,
    fp_amp,
    fp_peak,
    fp_noise,
    fp_acc_count,
    fp_pdoa,
    fp_sts_index,
    fp_sts_valid,
    fp_attack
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
  input wire [NVU_ACCCNT_W-1:0] sfd_acc_count;
  input wire sts_done;
  input wire [NVU_CHAINS*NVU_CIR_W-1:0] sts_cir_i;
  input wire [NVU_CHAINS*NVU_CIR_W-1:0] sts_cir_q;
  input wire [NVU_FP_SPAN_W-1:0] cfo_res_span;
  input wire [NVU_FP_INDEX_W-1:0] cfo_res_mean;
  input wire [NVU_FP_INDEX_W-1:0] cfo_res_sts;
  input wire cfg_chain;
  input wire [NVU_TAP_W-1:0] cfg_cir_peak;
  input wire [NVU_FP_CFG_W-1:0] cfg_fp_noise;
  input wire [NVU_FP_CFG_W-1:0] cfg_fp_peak;
  input wire [NVU_STSSEG_W-1:0] cfg_sts_segs;
  input wire [NVU_FP_CFG_W-1:0] cfg_sts_offset;
  input wire [NVU_FP_CFG_W-1:0] cfg_sts_margin;
  input wire [NVU_FP_CFG_W-1:0] cfg_sts_pnr;
  output reg fp_sts_rd;
  output reg [NVU_FP_STS_AW-1:0] fp_sts_addr;
  output reg fp_done;
  output reg [NVU_FP_INDEX_W-1:0] fp_index;
  output reg [NVU_FP_MAG_W-1:0] fp_amp;
  output reg [NVU_FP_MAG_W-1:0] fp_peak;
  output reg [NVU_FP_MAG_W-1:0] fp_noise;
  output reg [NVU_ACCCNT_W-1:0] fp_acc_count;
  output reg [NVU_FP_ANGLE_W-1:0] fp_pdoa;
  output reg [NVU_FP_INDEX_W-1:0] fp_sts_index;
  output reg fp_sts_valid;
  output reg fp_attack;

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
  // Preamble chain streams
  // ==========================================================================
  wire [                 NVU_CHAINS-1:0] chain_done;
  wire [    NVU_CHAINS*NVU_FP_MAG_W-1:0] chain_peak;
  wire [       NVU_CHAINS*NVU_TAP_W-1:0] chain_peak_tap;
  wire [   NVU_CHAINS*NVU_FP_NSUM_W-1:0] chain_noise_sum;
  wire [NVU_CHAINS*NVU_FP_WIN_MAG_W-1:0] chain_win;
  wire                                   pre_rotate;
  wire [    NVU_CHAINS*NVU_FP_MAG_W-1:0] pre_head_mag;
  wire [       NVU_CHAINS*NVU_CIR_W-1:0] pre_head_i;
  wire [       NVU_CHAINS*NVU_CIR_W-1:0] pre_head_q;
  // The preamble figures come from the chains, only the STS stream is tapped
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                 NVU_CHAINS-1:0] pre_mag_valid;
  wire [       NVU_CHAINS*NVU_TAP_W-1:0] pre_mag_index;
  wire [    NVU_CHAINS*NVU_FP_MAG_W-1:0] pre_mag;
  /* verilator lint_on UNUSEDSIGNAL */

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
          .chain_win      (chain_win[chain*NVU_FP_WIN_MAG_W+:NVU_FP_WIN_MAG_W]),
          .rotate         (pre_rotate),
          .head_mag       (pre_head_mag[chain*NVU_FP_MAG_W+:NVU_FP_MAG_W]),
          .head_i         (pre_head_i[chain*NVU_CIR_W+:NVU_CIR_W]),
          .head_q         (pre_head_q[chain*NVU_CIR_W+:NVU_CIR_W]),
          .tap_mag_valid  (pre_mag_valid[chain]),
          .tap_mag_index  (pre_mag_index[chain*NVU_TAP_W+:NVU_TAP_W]),
          .tap_mag        (pre_mag[chain*NVU_FP_MAG_W+:NVU_FP_MAG_W])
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
  // Preamble search and refinement
  // ==========================================================================
  wire                     pre_srch_done;
  wire                     pre_srch_found;
  wire [NVU_FP_SLOT_W-1:0] pre_srch_slot;
  wire [ NVU_FP_MAG_W-1:0] pre_srch_peak;
  wire [ NVU_FP_MAG_W-1:0] pre_srch_noise;
  wire [ NVU_ACCCNT_W-1:0] pre_srch_acc;
  wire [NVU_FP_SLOT_W-1:0] pre_srch_peak_slot;
  // The combined peak slot replaces the reported chain's peak tap
  /* verilator lint_off UNUSEDSIGNAL */
  wire [    NVU_TAP_W-1:0] pre_srch_peak_tap;
  /* verilator lint_on UNUSEDSIGNAL */

  nvu_fp_search #(
      .COMBINE(1)
  ) u_search (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (seq_abort),
      .start          (search_start),
      .cfg_chain      (cfg_chain),
      .cfg_fp_noise   (cfg_fp_noise),
      .cfg_fp_peak    (cfg_fp_peak),
      .win_start      (win_start_q),
      .noise_log2     (noise_log2_q),
      .acc_count      (sfd_acc_count),
      .chain_peak     (chain_peak),
      .chain_peak_tap (chain_peak_tap),
      .chain_noise_sum(chain_noise_sum),
      .chain_win      (chain_win),
      .srch_done      (pre_srch_done),
      .srch_found     (pre_srch_found),
      .srch_slot      (pre_srch_slot),
      .srch_peak      (pre_srch_peak),
      .srch_peak_tap  (pre_srch_peak_tap),
      .srch_peak_slot (pre_srch_peak_slot),
      .srch_noise     (pre_srch_noise),
      .srch_acc_count (pre_srch_acc)
  );

  wire signed [NVU_FP_POS_W-1:0] pre_peak_pos;

  assign pre_peak_pos = win_start_q + $signed(
      {{(NVU_FP_POS_W - NVU_FP_SLOT_W) {1'b0}}, pre_srch_peak_slot}
  );

  wire                      pre_done;
  wire [NVU_FP_INDEX_W-1:0] pre_index;
  wire [  NVU_FP_MAG_W-1:0] pre_amp;
  wire [NVU_FP_ANGLE_W-1:0] pre_pdoa;

  nvu_fp_refine #(
      .PDOA_EN(1)
  ) u_refine (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (seq_abort),
      .start    (pre_srch_done),
      .sel_chain(cfg_chain),
      .found    (pre_srch_found),
      .edge_slot(pre_srch_slot),
      .tap_base (win_start_q),
      .peak_pos (pre_peak_pos),
      .peak_mag (pre_srch_peak),
      .span     (cfo_res_span),
      .rotate   (pre_rotate),
      .head_mag (pre_head_mag),
      .head_i   (pre_head_i),
      .head_q   (pre_head_q),
      .done     (pre_done),
      .index    (pre_index),
      .amp      (pre_amp),
      .pdoa     (pre_pdoa)
  );

  // ==========================================================================
  // STS reads
  // ==========================================================================
  wire sts_frame;

  assign sts_frame = (cfg_sts_segs != {NVU_STSSEG_W{1'b0}});

  reg                     sts_tap_valid_q;
  reg [NVU_FP_STS_AW-1:0] sts_tap_q;
  reg                     sts_tap_last_q;
  reg                     sts_sel_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fp_sts_rd       <= 1'b0;
      fp_sts_addr     <= {NVU_FP_STS_AW{1'b0}};
      sts_tap_valid_q <= 1'b0;
      sts_tap_q       <= {NVU_FP_STS_AW{1'b0}};
      sts_tap_last_q  <= 1'b0;
      sts_sel_q       <= 1'b0;
    end else if (seq_abort) begin
      fp_sts_rd       <= 1'b0;
      fp_sts_addr     <= {NVU_FP_STS_AW{1'b0}};
      sts_tap_valid_q <= 1'b0;
      sts_tap_last_q  <= 1'b0;
    end else begin
      sts_tap_valid_q <= fp_sts_rd;
      sts_tap_q       <= fp_sts_addr;
      sts_tap_last_q  <= fp_sts_rd && (&fp_sts_addr);
      if (sts_done && sts_frame && !fp_sts_rd) begin
        fp_sts_rd   <= 1'b1;
        fp_sts_addr <= {NVU_FP_STS_AW{1'b0}};
        sts_sel_q   <= cfg_chain;
      end else if (fp_sts_rd) begin
        fp_sts_rd   <= ~&fp_sts_addr;
        fp_sts_addr <= fp_sts_addr + 1'b1;
      end
    end
  end

  // ==========================================================================
  // STS stream, search and refinement
  // ==========================================================================
  localparam signed [NVU_FP_POS_W-1:0] STS_WIN = NVU_FP_STS_WIN;

  wire                        sts_chain_done;
  wire [    NVU_FP_MAG_W-1:0] sts_chain_peak;
  wire [       NVU_TAP_W-1:0] sts_chain_peak_tap;
  wire [   NVU_FP_NSUM_W-1:0] sts_chain_noise_sum;
  wire [NVU_FP_WIN_MAG_W-1:0] sts_chain_win;
  wire                        sts_rotate;
  wire [    NVU_FP_MAG_W-1:0] sts_head_mag;
  wire [       NVU_CIR_W-1:0] sts_head_i;
  wire [       NVU_CIR_W-1:0] sts_head_q;
  wire                        sts_mag_valid;
  wire [       NVU_TAP_W-1:0] sts_mag_index;
  wire [    NVU_FP_MAG_W-1:0] sts_mag;

  nvu_fp_chain u_sts_chain (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (seq_abort),
      .dsp_valid      (sts_tap_valid_q),
      .dsp_tap        ({{(NVU_TAP_W - NVU_FP_STS_AW) {1'b0}}, sts_tap_q}),
      .dsp_i          (sts_cir_i[sts_sel_q*NVU_CIR_W+:NVU_CIR_W]),
      .dsp_q          (sts_cir_q[sts_sel_q*NVU_CIR_W+:NVU_CIR_W]),
      .dsp_done       (sts_tap_last_q),
      .win_start      (STS_WIN),
      .noise_start    ({NVU_FP_POS_W{1'b0}}),
      .chain_done     (sts_chain_done),
      .chain_peak     (sts_chain_peak),
      .chain_peak_tap (sts_chain_peak_tap),
      .chain_noise_sum(sts_chain_noise_sum),
      .chain_win      (sts_chain_win),
      .rotate         (sts_rotate),
      .head_mag       (sts_head_mag),
      .head_i         (sts_head_i),
      .head_q         (sts_head_q),
      .tap_mag_valid  (sts_mag_valid),
      .tap_mag_index  (sts_mag_index),
      .tap_mag        (sts_mag)
  );

  wire                     sts_srch_done;
  wire                     sts_srch_found;
  wire [NVU_FP_SLOT_W-1:0] sts_srch_slot;
  wire [ NVU_FP_MAG_W-1:0] sts_srch_peak;
  wire [    NVU_TAP_W-1:0] sts_srch_peak_tap;
  // The STS search reports no accumulation count, and the trust test forms
  // its own noise floor from the chain sum
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ NVU_FP_MAG_W-1:0] sts_srch_noise;
  wire [ NVU_ACCCNT_W-1:0] sts_srch_acc;
  wire [NVU_FP_SLOT_W-1:0] sts_srch_peak_slot;
  /* verilator lint_on UNUSEDSIGNAL */

  // Both chain inputs carry the selected STS chain
  nvu_fp_search #(
      .COMBINE(0)
  ) u_sts_search (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (seq_abort),
      .start          (sts_chain_done & ~seq_abort),
      .cfg_chain      (1'b0),
      .cfg_fp_noise   (cfg_fp_noise),
      .cfg_fp_peak    (cfg_fp_peak),
      .win_start      (STS_WIN),
      .noise_log2     (NVU_FP_STS_NLOG),
      .acc_count      ({NVU_ACCCNT_W{1'b0}}),
      .chain_peak     ({NVU_CHAINS{sts_chain_peak}}),
      .chain_peak_tap ({NVU_CHAINS{sts_chain_peak_tap}}),
      .chain_noise_sum({NVU_CHAINS{sts_chain_noise_sum}}),
      .chain_win      ({NVU_CHAINS{sts_chain_win}}),
      .srch_done      (sts_srch_done),
      .srch_found     (sts_srch_found),
      .srch_slot      (sts_srch_slot),
      .srch_peak      (sts_srch_peak),
      .srch_peak_tap  (sts_srch_peak_tap),
      .srch_peak_slot (sts_srch_peak_slot),
      .srch_noise     (sts_srch_noise),
      .srch_acc_count (sts_srch_acc)
  );

  // STS tap 0 sits at PEAK_TAP + OFFSET in the preamble numbering
  wire signed [NVU_FP_POS_W-1:0] sts_origin;
  wire signed [NVU_FP_POS_W-1:0] sts_base;
  wire signed [NVU_FP_POS_W-1:0] sts_peak_pos;

  assign sts_origin = peak_pos + {{(NVU_FP_POS_W - NVU_FP_CFG_W) {cfg_sts_offset[NVU_FP_CFG_W-1]}},
                                  cfg_sts_offset};
  assign sts_base = sts_origin + STS_WIN;
  assign sts_peak_pos = sts_origin + {{(NVU_FP_POS_W - NVU_TAP_W) {1'b0}}, sts_srch_peak_tap};

  wire                      sts_ref_done;
  wire [NVU_FP_INDEX_W-1:0] sts_ref_index;
  // The STS refinement measures no phase difference, and its amplitude is
  // not reported
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  NVU_FP_MAG_W-1:0] sts_ref_amp;
  wire [NVU_FP_ANGLE_W-1:0] sts_ref_pdoa;
  /* verilator lint_on UNUSEDSIGNAL */

  nvu_fp_refine #(
      .PDOA_EN(0)
  ) u_sts_refine (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (seq_abort),
      .start    (sts_srch_done),
      .sel_chain(1'b0),
      .found    (sts_srch_found),
      .edge_slot(sts_srch_slot),
      .tap_base (sts_base),
      .peak_pos (sts_peak_pos),
      .peak_mag (sts_srch_peak),
      .span     (cfo_res_span),
      .rotate   (sts_rotate),
      .head_mag ({NVU_CHAINS{sts_head_mag}}),
      .head_i   ({NVU_CHAINS{sts_head_i}}),
      .head_q   ({NVU_CHAINS{sts_head_q}}),
      .done     (sts_ref_done),
      .index    (sts_ref_index),
      .amp      (sts_ref_amp),
      .pdoa     (sts_ref_pdoa)
  );

  // ==========================================================================
  // STS sidelobe level
  // ==========================================================================
  // A forged STS still carries a pulse every P samples, so its CIR repeats the
  // channel every P taps with random gains. The taps a multiple of eight away
  // from the peak hold these copies. Each class of taps congruent modulo eight
  // keeps its three largest m and the sum of the others, so the sum over the
  // five smaller sidelobe taps of the peak's class is ready at the last read.
  reg     [      NVU_FP_MAG_W-1:0] class_first_q [0:NVU_FP_STS_CLASSES-1];
  reg     [      NVU_FP_MAG_W-1:0] class_second_q[0:NVU_FP_STS_CLASSES-1];
  reg     [      NVU_FP_MAG_W-1:0] class_third_q [0:NVU_FP_STS_CLASSES-1];
  reg     [     NVU_FP_SIDE_W-1:0] class_rest_q  [0:NVU_FP_STS_CLASSES-1];
  integer                          class_index;

  wire    [NVU_FP_STS_CLASS_W-1:0] sts_mag_class;
  wire                             sts_mag_first;
  wire    [      NVU_FP_MAG_W-1:0] class_first;
  wire    [      NVU_FP_MAG_W-1:0] class_second;
  wire    [      NVU_FP_MAG_W-1:0] class_third;
  wire    [     NVU_FP_SIDE_W-1:0] class_rest;
  wire                             above_first;
  wire                             above_second;
  wire                             above_third;
  wire    [      NVU_FP_MAG_W-1:0] new_first;
  wire    [      NVU_FP_MAG_W-1:0] new_second;
  wire    [      NVU_FP_MAG_W-1:0] new_third;
  wire    [     NVU_FP_SIDE_W-1:0] new_rest;

  assign sts_mag_class = sts_mag_index[NVU_FP_STS_CLASS_W-1:0];
  assign sts_mag_first = ~|sts_mag_index[NVU_TAP_W-1:NVU_FP_STS_CLASS_W];
  assign class_first = class_first_q[sts_mag_class];
  assign class_second = class_second_q[sts_mag_class];
  assign class_third = class_third_q[sts_mag_class];
  assign class_rest = class_rest_q[sts_mag_class];
  assign above_first = sts_mag > class_first;
  assign above_second = sts_mag > class_second;
  assign above_third = sts_mag > class_third;

  // The tap that leaves the three largest joins the rest
  assign new_first = above_first ? sts_mag : class_first;
  assign new_second = above_first ? class_first : (above_second ? sts_mag : class_second);
  assign new_third = above_second ? class_second : (above_third ? sts_mag : class_third);
  assign new_rest = class_rest + {{(NVU_FP_SIDE_W - NVU_FP_MAG_W) {1'b0}},
                                  (above_third ? class_third : sts_mag)};

  // The first eight STS taps reload their classes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (class_index = 0; class_index < NVU_FP_STS_CLASSES; class_index = class_index + 1) begin
        class_first_q[class_index]  <= {NVU_FP_MAG_W{1'b0}};
        class_second_q[class_index] <= {NVU_FP_MAG_W{1'b0}};
        class_third_q[class_index]  <= {NVU_FP_MAG_W{1'b0}};
        class_rest_q[class_index]   <= {NVU_FP_SIDE_W{1'b0}};
      end
    end else if (sts_mag_valid) begin
      for (class_index = 0; class_index < NVU_FP_STS_CLASSES; class_index = class_index + 1) begin
        if (sts_mag_class == class_index[NVU_FP_STS_CLASS_W-1:0]) begin
          if (sts_mag_first) begin
            class_first_q[class_index]  <= sts_mag;
            class_second_q[class_index] <= {NVU_FP_MAG_W{1'b0}};
            class_third_q[class_index]  <= {NVU_FP_MAG_W{1'b0}};
            class_rest_q[class_index]   <= {NVU_FP_SIDE_W{1'b0}};
          end else begin
            class_first_q[class_index]  <= new_first;
            class_second_q[class_index] <= new_second;
            class_third_q[class_index]  <= new_third;
            class_rest_q[class_index]   <= new_rest;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Trust level
  // ==========================================================================
  // Trust needs peak >= 5 x floor and 40 x peak + 5 x PNR x floor >= PNR x
  // side sum. The stages run freely from the figures taken at sts_chain_done
  // and settle within six cycles, long before sts_ref_done samples them.
  localparam integer PNR_HALF_W = NVU_FP_SIDE_W + 4;

  reg  [ NVU_FP_SIDE_W-1:0] side_sum_q;
  reg  [  NVU_FP_MAG_W-1:0] floor_q;
  reg  [  NVU_FP_MAG_W-1:0] trust_peak_q;
  reg  [ NVU_FP_SIDE_W-1:0] floor_side_q;
  reg  [ NVU_FP_SIDE_W-1:0] floor_limit_q;
  reg  [NVU_FP_TRUST_W-1:0] peak_forty_q;
  reg  [    PNR_HALF_W-1:0] side_lo_q;
  reg  [    PNR_HALF_W-1:0] side_hi_q;
  reg  [    PNR_HALF_W-1:0] floor_lo_q;
  reg  [    PNR_HALF_W-1:0] floor_hi_q;
  reg                       above_floor_q;
  reg  [NVU_FP_TRUST_W-1:0] side_prod_q;
  reg  [NVU_FP_TRUST_W-1:0] floor_prod_q;
  reg  [NVU_FP_TRUST_W-1:0] peak_side_q;
  reg                       level_ok_q;

  // Only the mean of the eight noise taps is kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ NVU_FP_NSUM_W-1:0] sts_noise_mean;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ NVU_FP_SIDE_W-1:0] floor_ext;
  wire [ NVU_FP_SIDE_W-1:0] trust_peak_ext;

  assign sts_noise_mean = sts_chain_noise_sum >> NVU_FP_STS_NLOG;
  assign floor_ext = {{(NVU_FP_SIDE_W - NVU_FP_MAG_W) {1'b0}}, floor_q};
  assign trust_peak_ext = {{(NVU_FP_SIDE_W - NVU_FP_MAG_W) {1'b0}}, trust_peak_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_sum_q    <= {NVU_FP_SIDE_W{1'b0}};
      floor_q       <= {NVU_FP_MAG_W{1'b0}};
      trust_peak_q  <= {NVU_FP_MAG_W{1'b0}};
      floor_side_q  <= {NVU_FP_SIDE_W{1'b0}};
      floor_limit_q <= {NVU_FP_SIDE_W{1'b0}};
      peak_forty_q  <= {NVU_FP_TRUST_W{1'b0}};
      side_lo_q     <= {PNR_HALF_W{1'b0}};
      side_hi_q     <= {PNR_HALF_W{1'b0}};
      floor_lo_q    <= {PNR_HALF_W{1'b0}};
      floor_hi_q    <= {PNR_HALF_W{1'b0}};
      above_floor_q <= 1'b0;
      side_prod_q   <= {NVU_FP_TRUST_W{1'b0}};
      floor_prod_q  <= {NVU_FP_TRUST_W{1'b0}};
      peak_side_q   <= {NVU_FP_TRUST_W{1'b0}};
      level_ok_q    <= 1'b0;
    end else begin
      if (sts_chain_done) begin
        side_sum_q   <= class_rest_q[sts_chain_peak_tap[NVU_FP_STS_CLASS_W-1:0]];
        floor_q      <= sts_noise_mean[NVU_FP_MAG_W-1:0];
        trust_peak_q <= sts_chain_peak;
      end

      // Constant multiples
      floor_side_q <= floor_ext * NVU_FP_SIDE_KEPT;
      floor_limit_q <= floor_ext * NVU_FP_STS_FLOOR;
      peak_forty_q <= {{(NVU_FP_TRUST_W - NVU_FP_MAG_W) {1'b0}}, trust_peak_q} * NVU_FP_PEAK_SCALE;

      // PNR products
      side_lo_q <= cfg_sts_pnr[3:0] * side_sum_q;
      side_hi_q <= cfg_sts_pnr[7:4] * side_sum_q;
      floor_lo_q <= cfg_sts_pnr[3:0] * floor_side_q;
      floor_hi_q <= cfg_sts_pnr[7:4] * floor_side_q;

      // Both sides of the compare
      above_floor_q <= trust_peak_ext >= floor_limit_q;
      side_prod_q <= {side_hi_q, 4'd0} + {5'd0, side_lo_q};
      floor_prod_q <= {floor_hi_q, 4'd0} + {5'd0, floor_lo_q};
      peak_side_q <= peak_forty_q + floor_prod_q;
      level_ok_q <= above_floor_q && (peak_side_q >= side_prod_q);
    end
  end

  // ==========================================================================
  // Agreement
  // ==========================================================================
  reg                              agr_valid_q;
  reg                              agr_found_q;
  reg                              agr_level_q;
  reg signed  [ NVU_FP_DIFF_W-1:0] diff_q;
  reg         [NVU_FP_INDEX_W-1:0] sts_index_q;

  wire signed [ NVU_FP_DIFF_W-1:0] sts_ref;
  wire signed [ NVU_FP_DIFF_W-1:0] pre_ref;

  assign sts_ref = $signed(
      {3'b000, sts_ref_index}
  ) - $signed(
      {{(NVU_FP_DIFF_W - NVU_FP_INDEX_W) {cfo_res_sts[NVU_FP_INDEX_W-1]}}, cfo_res_sts}
  );
  assign pre_ref = $signed(
      {3'b000, pre_index}
  ) - $signed(
      {{(NVU_FP_DIFF_W - NVU_FP_INDEX_W) {cfo_res_mean[NVU_FP_INDEX_W-1]}}, cfo_res_mean}
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      agr_valid_q <= 1'b0;
      agr_found_q <= 1'b0;
      agr_level_q <= 1'b0;
      diff_q      <= {NVU_FP_DIFF_W{1'b0}};
      sts_index_q <= {NVU_FP_INDEX_W{1'b0}};
    end else begin
      agr_valid_q <= sts_ref_done & ~seq_abort;
      if (sts_ref_done) begin
        agr_found_q <= sts_srch_found;
        agr_level_q <= level_ok_q;
        diff_q      <= sts_ref - pre_ref;
        sts_index_q <= sts_ref_index;
      end
    end
  end

  wire [NVU_FP_DIFF_W-1:0] diff_abs;
  wire [NVU_FP_DIFF_W-1:0] margin_units;
  wire                     sts_trusted;
  wire                     sts_agrees;

  assign diff_abs     = diff_q[NVU_FP_DIFF_W-1] ? -diff_q : diff_q;
  assign margin_units = {{(NVU_FP_DIFF_W - NVU_FP_CFG_W - 3) {1'b0}}, cfg_sts_margin, 3'd0};
  assign sts_trusted  = agr_found_q && agr_level_q;
  assign sts_agrees   = sts_trusted && (diff_abs <= margin_units);

  reg                       sts_ready_q;
  reg                       sts_valid_q;
  reg                       sts_attack_q;
  reg  [NVU_FP_INDEX_W-1:0] sts_result_q;

  // ==========================================================================
  // Results
  // ==========================================================================
  // In a frame with STS the preamble results wait for the STS agreement, so
  // every output changes in one fp_done.
  // The STS mode is taken with the despread pair, because the active set may
  // change before a frame whose STS failed is followed by the next despread.
  reg                       pre_ready_q;
  reg                       job_sts_q;
  wire                      commit;

  assign commit = pre_ready_q && (!job_sts_q || sts_ready_q) && !seq_abort;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_sts_q <= 1'b0;
    end else if (search_start) begin
      job_sts_q <= sts_frame;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_ready_q  <= 1'b0;
      sts_ready_q  <= 1'b0;
      sts_valid_q  <= 1'b0;
      sts_attack_q <= 1'b0;
      sts_result_q <= {NVU_FP_INDEX_W{1'b0}};
    end else if (seq_abort || commit || search_start) begin
      pre_ready_q <= 1'b0;
      sts_ready_q <= 1'b0;
    end else begin
      if (pre_done) begin
        pre_ready_q <= 1'b1;
      end
      if (agr_valid_q) begin
        sts_ready_q  <= 1'b1;
        sts_valid_q  <= sts_agrees;
        sts_attack_q <= ~sts_agrees;
        sts_result_q <= sts_index_q;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fp_done      <= 1'b0;
      fp_index     <= {NVU_FP_INDEX_W{1'b0}};
      fp_amp       <= {NVU_FP_MAG_W{1'b0}};
      fp_peak      <= {NVU_FP_MAG_W{1'b0}};
      fp_noise     <= {NVU_FP_MAG_W{1'b0}};
      fp_acc_count <= {NVU_ACCCNT_W{1'b0}};
      fp_pdoa      <= {NVU_FP_ANGLE_W{1'b0}};
      fp_sts_index <= {NVU_FP_INDEX_W{1'b0}};
      fp_sts_valid <= 1'b0;
      fp_attack    <= 1'b0;
    end else begin
      fp_done <= commit;
      if (commit) begin
        fp_index     <= pre_index;
        fp_amp       <= pre_amp;
        fp_peak      <= pre_srch_peak;
        fp_noise     <= pre_srch_noise;
        fp_acc_count <= pre_srch_acc;
        fp_pdoa      <= pre_pdoa;
        fp_sts_index <= job_sts_q ? sts_result_q : {NVU_FP_INDEX_W{1'b0}};
        fp_sts_valid <= job_sts_q && sts_valid_q;
        fp_attack    <= job_sts_q && sts_attack_q;
      end
    end
  end

endmodule
