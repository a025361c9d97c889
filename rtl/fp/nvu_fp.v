// ============================================================================
// nvu_fp.v : first paths, PDoA and STS trust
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
    sts_done,
    sts_cir_i,
    sts_cir_q,
    cfo_res_span,
    cfo_span_sts,
    cfg_chain,
    cfg_cir_peak,
    cfg_cfo_scale,
    cfg_fp_noise,
    cfg_fp_peak,
    cfg_sts_segs,
    cfg_sts_offset,
    cfg_sts_pnr,
    fp_sts_rd,
    fp_sts_addr,
    fp_done,
    fp_index,
    fp_amp,
    fp_peak,
    fp_noise,
    fp_pdoa,
    fp_sts_index,
    fp_sts_trust
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_cfo_defs.vh"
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
  input wire sts_done;
  input wire [NVU_CHAINS*NVU_CIR_W-1:0] sts_cir_i;
  input wire [NVU_CHAINS*NVU_CIR_W-1:0] sts_cir_q;
  input wire [NVU_FP_SPAN_W-1:0] cfo_res_span;
  input wire [NVU_FP_SPAN_W-1:0] cfo_span_sts;
  input wire cfg_chain;
  input wire [NVU_TAP_W-1:0] cfg_cir_peak;
  input wire [NVU_CFO_SCALE_W-1:0] cfg_cfo_scale;
  input wire [NVU_FP_CFG_W-1:0] cfg_fp_noise;
  input wire [NVU_FP_CFG_W-1:0] cfg_fp_peak;
  input wire [NVU_STSSEG_W-1:0] cfg_sts_segs;
  input wire [NVU_FP_CFG_W-1:0] cfg_sts_offset;
  input wire [NVU_FP_CFG_W-1:0] cfg_sts_pnr;
  output reg fp_sts_rd;
  output reg [NVU_FP_STS_AW-1:0] fp_sts_addr;
  output reg fp_done;
  output reg [NVU_FP_INDEX_W-1:0] fp_index;
  output reg [NVU_FP_MAG_W-1:0] fp_amp;
  output reg [NVU_FP_MAG_W-1:0] fp_peak;
  output reg [NVU_FP_MAG_W-1:0] fp_noise;
  output reg [NVU_FP_ANGLE_W-1:0] fp_pdoa;
  output reg [NVU_FP_INDEX_W-1:0] fp_sts_index;
  output reg fp_sts_trust;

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
  // Carrier factor
  // ==========================================================================
  localparam integer CARRIER_PROD_W = NVU_CFO_SCALE_W + NVU_FP_CARRIER_MUL_W;
  localparam [CARRIER_PROD_W-1:0] CARRIER_HALF = 1 << (NVU_FP_CARRIER_SHIFT - 1);

  wire [NVU_CFO_SCALE_W-1:0] scale;
  // The factor stays below 2^15 for every scale
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ CARRIER_PROD_W-1:0] carrier_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  assign scale = (cfg_cfo_scale == {NVU_CFO_SCALE_W{1'b0}}) ? NVU_CFO_SCALE_DEF : cfg_cfo_scale;

  reg [  CARRIER_PROD_W-1:0] carrier_prod_q;
  reg [NVU_FP_CARRIER_W-1:0] carrier_q;

  assign carrier_sum = carrier_prod_q + CARRIER_HALF;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carrier_prod_q <= {CARRIER_PROD_W{1'b0}};
      carrier_q      <= {NVU_FP_CARRIER_W{1'b0}};
    end else begin
      carrier_prod_q <= scale * NVU_FP_CARRIER_MUL;
      carrier_q <= carrier_sum[NVU_FP_CARRIER_SHIFT+:NVU_FP_CARRIER_W];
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
  // Preamble search
  // ==========================================================================
  wire                     pre_srch_done;
  wire                     pre_srch_found;
  wire [NVU_FP_SLOT_W-1:0] pre_srch_slot;
  wire [ NVU_FP_MAG_W-1:0] pre_srch_peak;
  wire [ NVU_FP_MAG_W-1:0] pre_srch_noise;
  wire [NVU_FP_SLOT_W-1:0] pre_srch_peak_slot;
  // The combined peak slot replaces the reported chain's peak tap
  /* verilator lint_off UNUSEDSIGNAL */
  wire [    NVU_TAP_W-1:0] pre_srch_peak_tap;
  /* verilator lint_on UNUSEDSIGNAL */

  nvu_fp_search #(
      .WIN_PEAK(1)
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
      .chain_peak     (chain_peak),
      .chain_peak_tap (chain_peak_tap),
      .chain_noise_sum(chain_noise_sum),
      .chain_win      (chain_win),
      .comb_peak      ({NVU_FP_CMAG_W{1'b0}}),
      .comb_peak_tap  ({NVU_TAP_W{1'b0}}),
      .srch_done      (pre_srch_done),
      .srch_found     (pre_srch_found),
      .srch_slot      (pre_srch_slot),
      .srch_peak      (pre_srch_peak),
      .srch_peak_tap  (pre_srch_peak_tap),
      .srch_peak_slot (pre_srch_peak_slot),
      .srch_noise     (pre_srch_noise)
  );

  wire signed [NVU_FP_POS_W-1:0] pre_peak_pos;

  assign pre_peak_pos = win_start_q + $signed(
      {{(NVU_FP_POS_W - NVU_FP_SLOT_W) {1'b0}}, pre_srch_peak_slot}
  );

  // ==========================================================================
  // STS reads
  // ==========================================================================
  wire sts_frame;

  assign sts_frame = (cfg_sts_segs != {NVU_STSSEG_W{1'b0}});

  reg                     sts_tap_valid_q;
  reg [NVU_FP_STS_AW-1:0] sts_tap_q;
  reg                     sts_tap_last_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fp_sts_rd       <= 1'b0;
      fp_sts_addr     <= {NVU_FP_STS_AW{1'b0}};
      sts_tap_valid_q <= 1'b0;
      sts_tap_q       <= {NVU_FP_STS_AW{1'b0}};
      sts_tap_last_q  <= 1'b0;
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
      end else if (fp_sts_rd) begin
        fp_sts_rd   <= ~&fp_sts_addr;
        fp_sts_addr <= fp_sts_addr + 1'b1;
      end
    end
  end

  // ==========================================================================
  // STS chain streams
  // ==========================================================================
  localparam signed [NVU_FP_POS_W-1:0] STS_WIN = NVU_FP_STS_WIN;

  // Chain 1 is read in step with chain 0, which paces both
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                 NVU_CHAINS-1:0] sts_chain_done;
  wire [                 NVU_CHAINS-1:0] sts_mag_valid;
  wire [       NVU_CHAINS*NVU_TAP_W-1:0] sts_mag_index;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [    NVU_CHAINS*NVU_FP_MAG_W-1:0] sts_chain_peak;
  wire [       NVU_CHAINS*NVU_TAP_W-1:0] sts_chain_peak_tap;
  wire [   NVU_CHAINS*NVU_FP_NSUM_W-1:0] sts_chain_noise_sum;
  wire [NVU_CHAINS*NVU_FP_WIN_MAG_W-1:0] sts_chain_win;
  wire                                   sts_rotate;
  wire [    NVU_CHAINS*NVU_FP_MAG_W-1:0] sts_head_mag;
  wire [       NVU_CHAINS*NVU_CIR_W-1:0] sts_head_i;
  wire [       NVU_CHAINS*NVU_CIR_W-1:0] sts_head_q;
  wire [    NVU_CHAINS*NVU_FP_MAG_W-1:0] sts_mag;

  generate
    for (chain = 0; chain < NVU_CHAINS; chain = chain + 1) begin : g_sts_chain
      nvu_fp_chain u_sts_chain (
          .clk            (clk),
          .rst_n          (rst_n),
          .flush          (seq_abort),
          .dsp_valid      (sts_tap_valid_q),
          .dsp_tap        ({{(NVU_TAP_W - NVU_FP_STS_AW) {1'b0}}, sts_tap_q}),
          .dsp_i          (sts_cir_i[chain*NVU_CIR_W+:NVU_CIR_W]),
          .dsp_q          (sts_cir_q[chain*NVU_CIR_W+:NVU_CIR_W]),
          .dsp_done       (sts_tap_last_q),
          .win_start      (STS_WIN),
          .noise_start    ({NVU_FP_POS_W{1'b0}}),
          .chain_done     (sts_chain_done[chain]),
          .chain_peak     (sts_chain_peak[chain*NVU_FP_MAG_W+:NVU_FP_MAG_W]),
          .chain_peak_tap (sts_chain_peak_tap[chain*NVU_TAP_W+:NVU_TAP_W]),
          .chain_noise_sum(sts_chain_noise_sum[chain*NVU_FP_NSUM_W+:NVU_FP_NSUM_W]),
          .chain_win      (sts_chain_win[chain*NVU_FP_WIN_MAG_W+:NVU_FP_WIN_MAG_W]),
          .rotate         (sts_rotate),
          .head_mag       (sts_head_mag[chain*NVU_FP_MAG_W+:NVU_FP_MAG_W]),
          .head_i         (sts_head_i[chain*NVU_CIR_W+:NVU_CIR_W]),
          .head_q         (sts_head_q[chain*NVU_CIR_W+:NVU_CIR_W]),
          .tap_mag_valid  (sts_mag_valid[chain]),
          .tap_mag_index  (sts_mag_index[chain*NVU_TAP_W+:NVU_TAP_W]),
          .tap_mag        (sts_mag[chain*NVU_FP_MAG_W+:NVU_FP_MAG_W])
      );
    end
  endgenerate

  // ==========================================================================
  // STS combined stream, peak and trust level
  // ==========================================================================
  wire                     comb_valid;
  wire [    NVU_TAP_W-1:0] comb_index;
  wire [NVU_FP_CMAG_W-1:0] comb_mag;

  assign comb_valid = sts_mag_valid[0];
  assign comb_index = sts_mag_index[0+:NVU_TAP_W];
  assign comb_mag = {1'b0, sts_mag[0+:NVU_FP_MAG_W]} + {1'b0, sts_mag[NVU_FP_MAG_W+:NVU_FP_MAG_W]};

  wire [NVU_FP_CMAG_W-1:0] sts_peak_q;
  wire [    NVU_TAP_W-1:0] sts_peak_tap_q;
  wire                     sts_level_q;
  wire [  NVU_FP_NSUM_W:0] sts_noise_sum;

  assign sts_noise_sum = {1'b0, sts_chain_noise_sum[0+:NVU_FP_NSUM_W]} +
      {1'b0, sts_chain_noise_sum[NVU_FP_NSUM_W+:NVU_FP_NSUM_W]};

  nvu_fp_trust u_trust (
      .clk        (clk),
      .rst_n      (rst_n),
      .tap_valid  (comb_valid),
      .tap_index  (comb_index),
      .tap_mag    (comb_mag),
      .reads_done (sts_chain_done[0]),
      .noise_sum  (sts_noise_sum),
      .cfg_sts_pnr(cfg_sts_pnr),
      .peak       (sts_peak_q),
      .peak_tap   (sts_peak_tap_q),
      .level      (sts_level_q)
  );

  // ==========================================================================
  // STS search
  // ==========================================================================
  wire                     sts_srch_done;
  wire                     sts_srch_found;
  wire [NVU_FP_SLOT_W-1:0] sts_srch_slot;
  wire [ NVU_FP_MAG_W-1:0] sts_srch_peak;
  // The trust test and the refinement take the combined figures, so the
  // per-chain figures of the STS search are not used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [    NVU_TAP_W-1:0] sts_srch_peak_tap;
  wire [ NVU_FP_MAG_W-1:0] sts_srch_noise;
  wire [NVU_FP_SLOT_W-1:0] sts_srch_peak_slot;
  /* verilator lint_on UNUSEDSIGNAL */

  nvu_fp_search #(
      .WIN_PEAK(0)
  ) u_sts_search (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (seq_abort),
      .start          (sts_chain_done[0] & ~seq_abort),
      .cfg_chain      (1'b0),
      .cfg_fp_noise   (cfg_fp_noise),
      .cfg_fp_peak    (cfg_fp_peak),
      .win_start      (STS_WIN),
      .noise_log2     (NVU_FP_STS_NLOG),
      .chain_peak     (sts_chain_peak),
      .chain_peak_tap (sts_chain_peak_tap),
      .chain_noise_sum(sts_chain_noise_sum),
      .chain_win      (sts_chain_win),
      .comb_peak      (sts_peak_q),
      .comb_peak_tap  (sts_peak_tap_q),
      .srch_done      (sts_srch_done),
      .srch_found     (sts_srch_found),
      .srch_slot      (sts_srch_slot),
      .srch_peak      (sts_srch_peak),
      .srch_peak_tap  (sts_srch_peak_tap),
      .srch_peak_slot (sts_srch_peak_slot),
      .srch_noise     (sts_srch_noise)
  );

  // STS tap 0 sits at PEAK_TAP + OFFSET in the preamble numbering
  wire signed [NVU_FP_POS_W-1:0] sts_origin;
  wire signed [NVU_FP_POS_W-1:0] sts_base;
  wire signed [NVU_FP_POS_W-1:0] sts_peak_pos;

  assign sts_origin = peak_pos + {{(NVU_FP_POS_W - NVU_FP_CFG_W) {cfg_sts_offset[NVU_FP_CFG_W-1]}},
                                  cfg_sts_offset};
  assign sts_base = sts_origin + STS_WIN;
  assign sts_peak_pos = sts_origin + {{(NVU_FP_POS_W - NVU_TAP_W) {1'b0}}, sts_peak_tap_q};

  // ==========================================================================
  // Shared refinement
  // ==========================================================================
  // One refinement serves both searches. The STS search ends more than a
  // hundred cycles after the preamble result is due, and no despread pair
  // finishes while the STS job runs, so the two jobs never overlap.
  reg eng_sts_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_sts_q <= 1'b0;
    end else if (pre_srch_done || sts_srch_done) begin
      eng_sts_q <= sts_srch_done;
    end
  end

  wire                                      eng_start;
  wire                                      eng_found;
  wire        [          NVU_FP_SLOT_W-1:0] eng_edge;
  wire signed [           NVU_FP_POS_W-1:0] eng_base;
  wire signed [           NVU_FP_POS_W-1:0] eng_peak_pos;
  wire        [           NVU_FP_MAG_W-1:0] eng_peak_mag;
  wire        [          NVU_FP_SPAN_W-1:0] eng_span;
  wire                                      eng_rotate;
  wire        [NVU_CHAINS*NVU_FP_MAG_W-1:0] eng_head_mag;
  wire        [   NVU_CHAINS*NVU_CIR_W-1:0] eng_head_i;
  wire        [   NVU_CHAINS*NVU_CIR_W-1:0] eng_head_q;

  assign eng_start    = pre_srch_done | sts_srch_done;
  assign eng_found    = sts_srch_done ? sts_srch_found : pre_srch_found;
  assign eng_edge     = sts_srch_done ? sts_srch_slot : pre_srch_slot;
  assign eng_base     = sts_srch_done ? sts_base : win_start_q;
  assign eng_peak_pos = sts_srch_done ? sts_peak_pos : pre_peak_pos;
  assign eng_peak_mag = sts_srch_done ? sts_srch_peak : pre_srch_peak;
  assign eng_span     = eng_sts_q ? cfo_span_sts : cfo_res_span;
  assign pre_rotate   = eng_rotate & ~eng_sts_q;
  assign sts_rotate   = eng_rotate & eng_sts_q;
  assign eng_head_mag = eng_sts_q ? sts_head_mag : pre_head_mag;
  assign eng_head_i   = eng_sts_q ? sts_head_i : pre_head_i;
  assign eng_head_q   = eng_sts_q ? sts_head_q : pre_head_q;

  wire                      eng_energy_valid;
  wire [NVU_FP_RATIO_W-1:0] eng_energy_1;
  wire [NVU_FP_RATIO_W-1:0] eng_energy_sum;
  wire                      eng_frac_valid;
  wire                      eng_frac_neg;
  wire [  NVU_FP_TPL_W-1:0] eng_frac_u;
  wire                      eng_path_found;
  wire [  NVU_FP_POS_W-1:0] eng_path_pos;
  wire [ NVU_FP_TAPS_W-1:0] eng_lobe_taps;
  wire [  NVU_FP_MAG_W-1:0] eng_amp;

  nvu_fp_refine u_refine (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (seq_abort),
      .start       (eng_start),
      .sel_chain   (cfg_chain),
      .found       (eng_found),
      .edge_slot   (eng_edge),
      .tap_base    (eng_base),
      .peak_pos    (eng_peak_pos),
      .peak_mag    (eng_peak_mag),
      .span        (eng_span),
      .rotate      (eng_rotate),
      .head_mag    (eng_head_mag),
      .head_i      (eng_head_i),
      .head_q      (eng_head_q),
      .energy_valid(eng_energy_valid),
      .energy_1    (eng_energy_1),
      .energy_sum  (eng_energy_sum),
      .frac_valid  (eng_frac_valid),
      .frac_neg    (eng_frac_neg),
      .frac_u      (eng_frac_u),
      .path_found  (eng_path_found),
      .path_pos    (eng_path_pos),
      .lobe_taps   (eng_lobe_taps),
      .amp         (eng_amp)
  );

  wire                      eng_done;
  wire [NVU_FP_INDEX_W-1:0] eng_index;
  wire [NVU_FP_ANGLE_W-1:0] eng_pdoa;

  nvu_fp_refer u_refer (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (seq_abort),
      .carrier     (carrier_q),
      .energy_valid(eng_energy_valid),
      .energy_1    (eng_energy_1),
      .energy_sum  (eng_energy_sum),
      .frac_valid  (eng_frac_valid),
      .frac_neg    (eng_frac_neg),
      .frac_u      (eng_frac_u),
      .path_found  (eng_path_found),
      .path_pos    (eng_path_pos),
      .lobe_taps   (eng_lobe_taps),
      .done        (eng_done),
      .index       (eng_index),
      .pdoa        (eng_pdoa)
  );

  // The STS job overwrites the engine outputs, so the preamble result is
  // kept here until fp_done
  wire                      pre_done;
  wire                      sts_ref_done;
  reg  [NVU_FP_INDEX_W-1:0] pre_index_q;
  reg  [  NVU_FP_MAG_W-1:0] pre_amp_q;
  reg  [NVU_FP_ANGLE_W-1:0] pre_pdoa_q;

  assign pre_done     = eng_done & ~eng_sts_q;
  assign sts_ref_done = eng_done & eng_sts_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_index_q <= {NVU_FP_INDEX_W{1'b0}};
      pre_amp_q   <= {NVU_FP_MAG_W{1'b0}};
      pre_pdoa_q  <= {NVU_FP_ANGLE_W{1'b0}};
    end else if (pre_done) begin
      pre_index_q <= eng_index;
      pre_amp_q   <= eng_amp;
      pre_pdoa_q  <= eng_pdoa;
    end
  end

  // ==========================================================================
  // Results
  // ==========================================================================
  // In a frame with STS the preamble results wait for the STS result, so
  // every output changes in one fp_done.
  // The STS mode is taken with the despread pair, because the active set may
  // change before a frame whose STS failed is followed by the next despread.
  reg                       pre_ready_q;
  reg                       sts_ready_q;
  reg                       sts_trust_q;
  reg  [NVU_FP_INDEX_W-1:0] sts_result_q;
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
      sts_trust_q  <= 1'b0;
      sts_result_q <= {NVU_FP_INDEX_W{1'b0}};
    end else if (seq_abort || commit || search_start) begin
      pre_ready_q <= 1'b0;
      sts_ready_q <= 1'b0;
    end else begin
      if (pre_done) begin
        pre_ready_q <= 1'b1;
      end
      if (sts_ref_done) begin
        sts_ready_q  <= 1'b1;
        sts_trust_q  <= sts_srch_found && sts_level_q;
        sts_result_q <= eng_index;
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
      fp_pdoa      <= {NVU_FP_ANGLE_W{1'b0}};
      fp_sts_index <= {NVU_FP_INDEX_W{1'b0}};
      fp_sts_trust <= 1'b0;
    end else begin
      fp_done <= commit;
      if (commit) begin
        fp_index     <= pre_index_q;
        fp_amp       <= pre_amp_q;
        fp_peak      <= pre_srch_peak;
        fp_noise     <= pre_srch_noise;
        fp_pdoa      <= pre_pdoa_q;
        fp_sts_index <= job_sts_q ? sts_result_q : {NVU_FP_INDEX_W{1'b0}};
        fp_sts_trust <= job_sts_q && sts_trust_q;
      end
    end
  end

endmodule
