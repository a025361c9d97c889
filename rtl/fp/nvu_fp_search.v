// ============================================================================
// nvu_fp_search.v : thresholds and fixed-time leading-edge search
// ============================================================================
module nvu_fp_search #(
    parameter integer WIN_PEAK = 1
) (
    clk,
    rst_n,
    flush,
    start,
    cfg_chain,
    cfg_fp_noise,
    cfg_fp_peak,
    win_start,
    noise_log2,
    chain_peak,
    chain_peak_tap,
    chain_noise_sum,
    chain_win,
    comb_peak,
    comb_peak_tap,
    srch_done,
    srch_found,
    srch_slot,
    srch_peak,
    srch_peak_tap,
    srch_peak_slot,
    srch_noise
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_fp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire start;
  input wire cfg_chain;
  input wire [NVU_FP_CFG_W-1:0] cfg_fp_noise;
  input wire [NVU_FP_CFG_W-1:0] cfg_fp_peak;
  input wire [NVU_FP_POS_W-1:0] win_start;
  input wire [NVU_FP_NLOG_W-1:0] noise_log2;
  input wire [NVU_CHAINS*NVU_FP_MAG_W-1:0] chain_peak;
  input wire [NVU_CHAINS*NVU_TAP_W-1:0] chain_peak_tap;
  input wire [NVU_CHAINS*NVU_FP_NSUM_W-1:0] chain_noise_sum;
  input wire [NVU_CHAINS*NVU_FP_WIN_MAG_W-1:0] chain_win;
  // The window tree replaces the combined peak of the whole stream
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [NVU_FP_CMAG_W-1:0] comb_peak;
  input wire [NVU_TAP_W-1:0] comb_peak_tap;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg srch_done;
  output reg srch_found;
  output reg [NVU_FP_SLOT_W-1:0] srch_slot;
  output reg [NVU_FP_MAG_W-1:0] srch_peak;
  output reg [NVU_TAP_W-1:0] srch_peak_tap;
  output reg [NVU_FP_SLOT_W-1:0] srch_peak_slot;
  output reg [NVU_FP_MAG_W-1:0] srch_noise;

  localparam integer CMAG_W = NVU_FP_CMAG_W;
  localparam integer ENTRY_W = CMAG_W + NVU_FP_SLOT_W;

  // ==========================================================================
  // Combined slot magnitudes
  // ==========================================================================
  wire [CMAG_W-1:0] comb_mag[0:NVU_FP_WIN_TAPS-1];
  genvar comb_slot;

  generate
    for (comb_slot = 0; comb_slot < NVU_FP_WIN_TAPS; comb_slot = comb_slot + 1) begin : g_comb
      assign comb_mag[comb_slot] =
          {1'b0, chain_win[comb_slot*NVU_FP_MAG_W+:NVU_FP_MAG_W]} +
          {1'b0, chain_win[NVU_FP_WIN_MAG_W+comb_slot*NVU_FP_MAG_W+:NVU_FP_MAG_W]};
    end
  endgenerate

  // Larger of two entries, the lower slot on a tie
  function automatic [ENTRY_W-1:0] pick;
    input [ENTRY_W-1:0] low;
    input [ENTRY_W-1:0] high;
    begin
      pick = (low[ENTRY_W-1:NVU_FP_SLOT_W] >= high[ENTRY_W-1:NVU_FP_SLOT_W]) ? low : high;
    end
  endfunction

  // ==========================================================================
  // Stage 0, combined peak
  // ==========================================================================
  wire                     tree_valid;
  wire [       CMAG_W-1:0] tree_peak;
  wire [NVU_FP_SLOT_W-1:0] tree_slot;
  reg                      job_chain_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_chain_q <= 1'b0;
    end else if (start) begin
      job_chain_q <= cfg_chain;
    end
  end

  generate
    if (WIN_PEAK != 0) begin : g_tree
      // 32 to 8 entries, 8 to 2, then 2 to 1, one stage each
      reg     [ENTRY_W-1:0] level_a_q [                0:7];
      reg     [ENTRY_W-1:0] level_b_q [                0:1];
      reg     [ENTRY_W-1:0] level_c_q;
      reg                   valid_a_q;
      reg                   valid_b_q;
      reg                   valid_c_q;
      wire    [ENTRY_W-1:0] leaf      [0:NVU_FP_WIN_TAPS-1];
      integer               entry;
      genvar leaf_slot;

      for (leaf_slot = 0; leaf_slot < NVU_FP_WIN_TAPS; leaf_slot = leaf_slot + 1) begin : g_leaf
        localparam [NVU_FP_SLOT_W-1:0] LEAF_SLOT = leaf_slot[NVU_FP_SLOT_W-1:0];
        assign leaf[leaf_slot] = {comb_mag[leaf_slot], LEAF_SLOT};
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_a_q <= 1'b0;
          valid_b_q <= 1'b0;
          valid_c_q <= 1'b0;
          for (entry = 0; entry < 8; entry = entry + 1) begin
            level_a_q[entry] <= {ENTRY_W{1'b0}};
          end
          level_b_q[0] <= {ENTRY_W{1'b0}};
          level_b_q[1] <= {ENTRY_W{1'b0}};
          level_c_q    <= {ENTRY_W{1'b0}};
        end else begin
          valid_a_q <= start & ~flush;
          valid_b_q <= valid_a_q & ~flush;
          valid_c_q <= valid_b_q & ~flush;
          if (start) begin
            for (entry = 0; entry < 8; entry = entry + 1) begin
              level_a_q[entry] <= pick(pick(leaf[4*entry], leaf[4*entry+1]),
                                       pick(leaf[4*entry+2], leaf[4*entry+3]));
            end
          end
          if (valid_a_q) begin
            level_b_q[0] <= pick(
                pick(level_a_q[0], level_a_q[1]), pick(level_a_q[2], level_a_q[3])
            );
            level_b_q[1] <= pick(
                pick(level_a_q[4], level_a_q[5]), pick(level_a_q[6], level_a_q[7])
            );
          end
          if (valid_b_q) begin
            level_c_q <= pick(level_b_q[0], level_b_q[1]);
          end
        end
      end

      assign tree_valid = valid_c_q;
      assign tree_peak  = level_c_q[ENTRY_W-1:NVU_FP_SLOT_W];
      assign tree_slot  = level_c_q[NVU_FP_SLOT_W-1:0];
    end else begin : g_no_tree
      assign tree_valid = 1'b0;
      assign tree_peak  = {CMAG_W{1'b0}};
      assign tree_slot  = {NVU_FP_SLOT_W{1'b0}};
    end
  endgenerate

  // ==========================================================================
  // Stage 1, search and reported figures
  // ==========================================================================
  wire                     sel_go;
  wire                     sel_chain;
  wire [NVU_FP_NSUM_W-1:0] noise_sum;
  wire [  NVU_FP_NSUM_W:0] noise_pair;
  // The mean of at most 2^k taps shifted by k always fits the magnitude width
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NVU_FP_NSUM_W-1:0] noise_mean;
  wire [  NVU_FP_NSUM_W:0] noise_pair_mean;
  /* verilator lint_on UNUSEDSIGNAL */

  assign sel_go = (WIN_PEAK != 0) ? tree_valid : start;
  assign sel_chain = (WIN_PEAK != 0) ? job_chain_q : cfg_chain;
  assign noise_sum = chain_noise_sum[sel_chain*NVU_FP_NSUM_W+:NVU_FP_NSUM_W];
  assign noise_mean = noise_sum >> noise_log2;
  assign noise_pair      = {1'b0, chain_noise_sum[0+:NVU_FP_NSUM_W]} +
      {1'b0, chain_noise_sum[NVU_FP_NSUM_W+:NVU_FP_NSUM_W]};
  assign noise_pair_mean = noise_pair >> noise_log2;

  wire signed [NVU_FP_POS_W-1:0] comb_peak_pos;

  assign comb_peak_pos = {{(NVU_FP_POS_W - NVU_TAP_W) {1'b0}}, comb_peak_tap};

  reg                            sel_valid_q;
  reg        [       CMAG_W-1:0] sel_peak_q;
  reg        [       CMAG_W-1:0] sel_noise_q;
  reg signed [ NVU_FP_POS_W-1:0] sel_limit_q;
  reg        [NVU_FP_SLOT_W-1:0] sel_peak_slot_q;
  reg        [ NVU_FP_MAG_W-1:0] rep_peak_q;
  reg        [    NVU_TAP_W-1:0] rep_peak_tap_q;
  reg        [ NVU_FP_MAG_W-1:0] rep_noise_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_valid_q     <= 1'b0;
      sel_peak_q      <= {CMAG_W{1'b0}};
      sel_noise_q     <= {CMAG_W{1'b0}};
      sel_limit_q     <= {NVU_FP_POS_W{1'b0}};
      sel_peak_slot_q <= {NVU_FP_SLOT_W{1'b0}};
      rep_peak_q      <= {NVU_FP_MAG_W{1'b0}};
      rep_peak_tap_q  <= {NVU_TAP_W{1'b0}};
      rep_noise_q     <= {NVU_FP_MAG_W{1'b0}};
    end else begin
      sel_valid_q <= sel_go & ~flush;
      if (sel_go) begin
        rep_peak_q     <= chain_peak[sel_chain*NVU_FP_MAG_W+:NVU_FP_MAG_W];
        rep_peak_tap_q <= chain_peak_tap[sel_chain*NVU_TAP_W+:NVU_TAP_W];
        rep_noise_q    <= noise_mean[NVU_FP_MAG_W-1:0];
        if (WIN_PEAK != 0) begin
          sel_peak_q      <= tree_peak;
          sel_noise_q     <= noise_pair_mean[CMAG_W-1:0];
          sel_limit_q     <= {{(NVU_FP_POS_W - NVU_FP_SLOT_W) {1'b0}}, tree_slot};
          sel_peak_slot_q <= tree_slot;
        end else begin
          sel_peak_q      <= comb_peak;
          sel_noise_q     <= noise_pair_mean[CMAG_W-1:0];
          sel_limit_q     <= comb_peak_pos - win_start;
          sel_peak_slot_q <= {NVU_FP_SLOT_W{1'b0}};
        end
      end
    end
  end

  // ==========================================================================
  // Stage 2, threshold partial products
  // ==========================================================================
  // Each 8x25 product is split by factor nibble and summed in the next stage,
  // which keeps the multiply inside one cycle at 62.4 MHz.
  localparam integer HALF_W = CMAG_W + 4;

  reg                           part_valid_q;
  reg        [      HALF_W-1:0] noise_lo_q;
  reg        [      HALF_W-1:0] noise_hi_q;
  reg        [      HALF_W-1:0] peak_lo_q;
  reg        [      HALF_W-1:0] peak_hi_q;
  reg signed [NVU_FP_POS_W-1:0] part_limit_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_valid_q <= 1'b0;
      noise_lo_q   <= {HALF_W{1'b0}};
      noise_hi_q   <= {HALF_W{1'b0}};
      peak_lo_q    <= {HALF_W{1'b0}};
      peak_hi_q    <= {HALF_W{1'b0}};
      part_limit_q <= {NVU_FP_POS_W{1'b0}};
    end else begin
      part_valid_q <= sel_valid_q & ~flush;
      if (sel_valid_q) begin
        noise_lo_q   <= cfg_fp_noise[3:0] * sel_noise_q;
        noise_hi_q   <= cfg_fp_noise[7:4] * sel_noise_q;
        peak_lo_q    <= cfg_fp_peak[3:0] * sel_peak_q;
        peak_hi_q    <= cfg_fp_peak[7:4] * sel_peak_q;
        part_limit_q <= sel_limit_q;
      end
    end
  end

  // ==========================================================================
  // Stage 2b, threshold products
  // ==========================================================================
  // Fraction bits are dropped, so each threshold is the floor of its product
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NVU_FP_PROD_W-1:0] noise_prod;
  wire [NVU_FP_PROD_W-1:0] peak_prod;
  /* verilator lint_on UNUSEDSIGNAL */

  assign noise_prod = {noise_hi_q, 4'd0} + {4'd0, noise_lo_q};
  assign peak_prod  = {peak_hi_q, 4'd0} + {4'd0, peak_lo_q};

  reg                           thr_valid_q;
  reg        [NVU_FP_THR_W-1:0] thr_noise_q;
  reg        [      CMAG_W-1:0] thr_peak_q;
  reg signed [NVU_FP_POS_W-1:0] slot_limit_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      thr_valid_q  <= 1'b0;
      thr_noise_q  <= {NVU_FP_THR_W{1'b0}};
      thr_peak_q   <= {CMAG_W{1'b0}};
      slot_limit_q <= {NVU_FP_POS_W{1'b0}};
    end else begin
      thr_valid_q <= part_valid_q & ~flush;
      if (part_valid_q) begin
        thr_noise_q  <= noise_prod[NVU_FP_PROD_W-1:NVU_FP_NOISE_FRAC];
        thr_peak_q   <= peak_prod[NVU_FP_PROD_W-1:NVU_FP_PEAK_FRAC];
        slot_limit_q <= part_limit_q;
      end
    end
  end

  // ==========================================================================
  // Stage 3, threshold and peak mask
  // ==========================================================================
  // Slots past the peak are masked, so the first path can never land after
  // the peak even when the window runs beyond it.
  wire [NVU_FP_THR_W-1:0] thr_peak_ext;

  assign thr_peak_ext = {{(NVU_FP_THR_W - CMAG_W) {1'b0}}, thr_peak_q};

  reg                           mask_valid_q;
  reg     [   NVU_FP_THR_W-1:0] thr_q;
  reg     [NVU_FP_WIN_TAPS-1:0] mask_q;
  integer                       mask_slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_valid_q <= 1'b0;
      thr_q        <= {NVU_FP_THR_W{1'b0}};
      mask_q       <= {NVU_FP_WIN_TAPS{1'b0}};
    end else begin
      mask_valid_q <= thr_valid_q & ~flush;
      if (thr_valid_q) begin
        thr_q <= (thr_noise_q > thr_peak_ext) ? thr_noise_q : thr_peak_ext;
        for (mask_slot = 0; mask_slot < NVU_FP_WIN_TAPS; mask_slot = mask_slot + 1) begin
          mask_q[mask_slot] <= (slot_limit_q >= $signed(mask_slot[NVU_FP_POS_W-1:0]));
        end
      end
    end
  end

  // ==========================================================================
  // Stage 4, per-slot compare
  // ==========================================================================
  wire [NVU_FP_WIN_TAPS-1:0] over_thr;

  genvar over_slot;

  generate
    for (over_slot = 0; over_slot < NVU_FP_WIN_TAPS; over_slot = over_slot + 1) begin : g_over
      assign over_thr[over_slot] =
          ({{(NVU_FP_THR_W - CMAG_W) {1'b0}}, comb_mag[over_slot]} > thr_q);
    end
  endgenerate

  reg                       qual_valid_q;
  reg [NVU_FP_WIN_TAPS-1:0] qual_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qual_valid_q <= 1'b0;
      qual_q       <= {NVU_FP_WIN_TAPS{1'b0}};
    end else begin
      qual_valid_q <= mask_valid_q & ~flush;
      if (mask_valid_q) begin
        qual_q <= mask_q & over_thr;
      end
    end
  end

  // ==========================================================================
  // Stage 5, earliest qualifying slot
  // ==========================================================================
  reg     [NVU_FP_SLOT_W-1:0] first_slot;
  integer                     scan_slot;

  always @(*) begin
    first_slot = {NVU_FP_SLOT_W{1'b0}};
    for (scan_slot = NVU_FP_WIN_TAPS - 1; scan_slot >= 0; scan_slot = scan_slot - 1) begin
      if (qual_q[scan_slot]) begin
        first_slot = scan_slot[NVU_FP_SLOT_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      srch_done      <= 1'b0;
      srch_found     <= 1'b0;
      srch_slot      <= {NVU_FP_SLOT_W{1'b0}};
      srch_peak      <= {NVU_FP_MAG_W{1'b0}};
      srch_peak_tap  <= {NVU_TAP_W{1'b0}};
      srch_peak_slot <= {NVU_FP_SLOT_W{1'b0}};
      srch_noise     <= {NVU_FP_MAG_W{1'b0}};
    end else begin
      srch_done <= qual_valid_q & ~flush;
      if (qual_valid_q & ~flush) begin
        srch_found     <= |qual_q;
        srch_slot      <= first_slot;
        srch_peak      <= rep_peak_q;
        srch_peak_tap  <= rep_peak_tap_q;
        srch_peak_slot <= sel_peak_slot_q;
        srch_noise     <= rep_noise_q;
      end
    end
  end

endmodule
