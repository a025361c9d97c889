// ============================================================================
// nvu_fp_search.v : thresholds and fixed-time leading-edge search
// ============================================================================
module nvu_fp_search (
    clk,
    rst_n,
    flush,
    start,
    cfg_chain,
    cfg_fp_noise,
    cfg_fp_peak,
    win_start,
    noise_log2,
    acc_count,
    chain_peak,
    chain_peak_tap,
    chain_noise_sum,
    chain_win,
    srch_done,
    srch_found,
    srch_slot,
    srch_peak,
    srch_peak_tap,
    srch_noise,
    srch_acc_count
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
  input wire [NVU_ACCCNT_W-1:0] acc_count;
  input wire [NVU_CHAINS*NVU_FP_MAG_W-1:0] chain_peak;
  input wire [NVU_CHAINS*NVU_TAP_W-1:0] chain_peak_tap;
  input wire [NVU_CHAINS*NVU_FP_NSUM_W-1:0] chain_noise_sum;
  input wire [NVU_CHAINS*NVU_FP_WIN_MAG_W-1:0] chain_win;
  output reg srch_done;
  output reg srch_found;
  output reg [NVU_FP_SLOT_W-1:0] srch_slot;
  output reg [NVU_FP_MAG_W-1:0] srch_peak;
  output reg [NVU_TAP_W-1:0] srch_peak_tap;
  output reg [NVU_FP_MAG_W-1:0] srch_noise;
  output reg [NVU_ACCCNT_W-1:0] srch_acc_count;

  // ==========================================================================
  // Stage 1, chain figures
  // ==========================================================================
  wire [NVU_FP_NSUM_W-1:0] noise_sum;
  // The mean of at most 2^k taps shifted by k always fits the magnitude width
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NVU_FP_NSUM_W-1:0] noise_mean;
  /* verilator lint_on UNUSEDSIGNAL */

  assign noise_sum  = chain_noise_sum[cfg_chain*NVU_FP_NSUM_W+:NVU_FP_NSUM_W];
  assign noise_mean = noise_sum >> noise_log2;

  reg                    sel_valid_q;
  reg                    sel_chain_q;
  reg [NVU_FP_MAG_W-1:0] sel_peak_q;
  reg [   NVU_TAP_W-1:0] sel_peak_tap_q;
  reg [NVU_FP_MAG_W-1:0] sel_noise_q;
  reg [NVU_ACCCNT_W-1:0] sel_acc_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_valid_q    <= 1'b0;
      sel_chain_q    <= 1'b0;
      sel_peak_q     <= {NVU_FP_MAG_W{1'b0}};
      sel_peak_tap_q <= {NVU_TAP_W{1'b0}};
      sel_noise_q    <= {NVU_FP_MAG_W{1'b0}};
      sel_acc_q      <= {NVU_ACCCNT_W{1'b0}};
    end else begin
      sel_valid_q <= start & ~flush;
      if (start) begin
        sel_chain_q    <= cfg_chain;
        sel_peak_q     <= chain_peak[cfg_chain*NVU_FP_MAG_W+:NVU_FP_MAG_W];
        sel_peak_tap_q <= chain_peak_tap[cfg_chain*NVU_TAP_W+:NVU_TAP_W];
        sel_noise_q    <= noise_mean[NVU_FP_MAG_W-1:0];
        sel_acc_q      <= acc_count;
      end
    end
  end

  // ==========================================================================
  // Stage 2, threshold partial products
  // ==========================================================================
  // Each 8x24 product is split by factor nibble and summed in the next stage,
  // which keeps the multiply inside one cycle at 62.4 MHz.
  localparam integer HALF_W = NVU_FP_MAG_W + 4;

  wire signed [NVU_FP_POS_W-1:0] peak_pos;

  assign peak_pos = {{(NVU_FP_POS_W - NVU_TAP_W) {1'b0}}, sel_peak_tap_q};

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
        part_limit_q <= peak_pos - win_start;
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
  reg        [NVU_FP_MAG_W-1:0] thr_peak_q;
  reg signed [NVU_FP_POS_W-1:0] slot_limit_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      thr_valid_q  <= 1'b0;
      thr_noise_q  <= {NVU_FP_THR_W{1'b0}};
      thr_peak_q   <= {NVU_FP_MAG_W{1'b0}};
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
  // Slots past the peak tap are masked, so the first path can never land
  // after the peak even when the window runs beyond it.
  wire [NVU_FP_THR_W-1:0] thr_peak_ext;

  assign thr_peak_ext = {{(NVU_FP_THR_W - NVU_FP_MAG_W) {1'b0}}, thr_peak_q};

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
  wire [NVU_FP_WIN_MAG_W-1:0] sel_win;
  wire [ NVU_FP_WIN_TAPS-1:0] over_thr;

  assign sel_win = chain_win[sel_chain_q*NVU_FP_WIN_MAG_W+:NVU_FP_WIN_MAG_W];

  genvar over_slot;

  generate
    for (over_slot = 0; over_slot < NVU_FP_WIN_TAPS; over_slot = over_slot + 1) begin : g_over
      wire [NVU_FP_THR_W-1:0] slot_mag;

      assign slot_mag = {
        {(NVU_FP_THR_W - NVU_FP_MAG_W) {1'b0}}, sel_win[over_slot*NVU_FP_MAG_W+:NVU_FP_MAG_W]
      };
      assign over_thr[over_slot] = (slot_mag > thr_q);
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
      srch_noise     <= {NVU_FP_MAG_W{1'b0}};
      srch_acc_count <= {NVU_ACCCNT_W{1'b0}};
    end else begin
      srch_done <= qual_valid_q & ~flush;
      if (qual_valid_q & ~flush) begin
        srch_found     <= |qual_q;
        srch_slot      <= first_slot;
        srch_peak      <= sel_peak_q;
        srch_peak_tap  <= sel_peak_tap_q;
        srch_noise     <= sel_noise_q;
        srch_acc_count <= sel_acc_q;
      end
    end
  end

endmodule
