// ============================================================================
// nvu_fp_trust.v : STS combined peak, sidelobe sum and trust level
// ============================================================================
module nvu_fp_trust (
    clk,
    rst_n,
    tap_valid,
    tap_index,
    tap_mag,
    reads_done,
    noise_sum,
    cfg_sts_pnr,
    peak,
    peak_tap,
    level
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_fp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire tap_valid;
  input wire [NVU_TAP_W-1:0] tap_index;
  input wire [NVU_FP_CMAG_W-1:0] tap_mag;
  input wire reads_done;
  input wire [NVU_FP_NSUM_W:0] noise_sum;
  input wire [NVU_FP_CFG_W-1:0] cfg_sts_pnr;
  output reg [NVU_FP_CMAG_W-1:0] peak;
  output reg [NVU_TAP_W-1:0] peak_tap;
  output reg level;

  // ==========================================================================
  // Combined peak
  // ==========================================================================
  // Tap 0 opens the reads, and a strict compare keeps the earliest of equal
  // peaks
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak     <= {NVU_FP_CMAG_W{1'b0}};
      peak_tap <= {NVU_TAP_W{1'b0}};
    end else if (tap_valid && ((tap_index == {NVU_TAP_W{1'b0}}) || (tap_mag > peak))) begin
      peak     <= tap_mag;
      peak_tap <= tap_index;
    end
  end

  // ==========================================================================
  // STS sidelobe level
  // ==========================================================================
  // A forged STS still carries a pulse every P samples, so its CIR repeats the
  // channel every P taps with random gains. The taps a multiple of eight away
  // from the peak hold these copies. Each class of taps congruent modulo eight
  // keeps its three largest M and the sum of the others, so the sum over the
  // five smaller sidelobe taps of the peak's class is ready at the last read.
  reg     [     NVU_FP_CMAG_W-1:0] class_first_q [0:NVU_FP_STS_CLASSES-1];
  reg     [     NVU_FP_CMAG_W-1:0] class_second_q[0:NVU_FP_STS_CLASSES-1];
  reg     [     NVU_FP_CMAG_W-1:0] class_third_q [0:NVU_FP_STS_CLASSES-1];
  reg     [     NVU_FP_SIDE_W-1:0] class_rest_q  [0:NVU_FP_STS_CLASSES-1];
  integer                          class_index;

  wire    [NVU_FP_STS_CLASS_W-1:0] tap_class;
  wire                             class_open;
  wire    [     NVU_FP_CMAG_W-1:0] class_first;
  wire    [     NVU_FP_CMAG_W-1:0] class_second;
  wire    [     NVU_FP_CMAG_W-1:0] class_third;
  wire    [     NVU_FP_SIDE_W-1:0] class_rest;
  wire                             above_first;
  wire                             above_second;
  wire                             above_third;
  wire    [     NVU_FP_CMAG_W-1:0] new_first;
  wire    [     NVU_FP_CMAG_W-1:0] new_second;
  wire    [     NVU_FP_CMAG_W-1:0] new_third;
  wire    [     NVU_FP_SIDE_W-1:0] new_rest;

  assign tap_class = tap_index[NVU_FP_STS_CLASS_W-1:0];
  assign class_open = ~|tap_index[NVU_TAP_W-1:NVU_FP_STS_CLASS_W];
  assign class_first = class_first_q[tap_class];
  assign class_second = class_second_q[tap_class];
  assign class_third = class_third_q[tap_class];
  assign class_rest = class_rest_q[tap_class];
  assign above_first = tap_mag > class_first;
  assign above_second = tap_mag > class_second;
  assign above_third = tap_mag > class_third;

  // The tap that leaves the three largest joins the rest
  assign new_first = above_first ? tap_mag : class_first;
  assign new_second = above_first ? class_first : (above_second ? tap_mag : class_second);
  assign new_third = above_second ? class_second : (above_third ? tap_mag : class_third);
  assign new_rest = class_rest + {{(NVU_FP_SIDE_W - NVU_FP_CMAG_W) {1'b0}},
                                  (above_third ? class_third : tap_mag)};

  // The first eight STS taps reload their classes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (class_index = 0; class_index < NVU_FP_STS_CLASSES; class_index = class_index + 1) begin
        class_first_q[class_index]  <= {NVU_FP_CMAG_W{1'b0}};
        class_second_q[class_index] <= {NVU_FP_CMAG_W{1'b0}};
        class_third_q[class_index]  <= {NVU_FP_CMAG_W{1'b0}};
        class_rest_q[class_index]   <= {NVU_FP_SIDE_W{1'b0}};
      end
    end else if (tap_valid) begin
      for (class_index = 0; class_index < NVU_FP_STS_CLASSES; class_index = class_index + 1) begin
        if (tap_class == class_index[NVU_FP_STS_CLASS_W-1:0]) begin
          if (class_open) begin
            class_first_q[class_index]  <= tap_mag;
            class_second_q[class_index] <= {NVU_FP_CMAG_W{1'b0}};
            class_third_q[class_index]  <= {NVU_FP_CMAG_W{1'b0}};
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
  // side sum. The stages run freely from the figures taken at the end of the
  // reads and settle within six cycles, long before sts_ref_done samples them.
  localparam integer PNR_HALF_W = NVU_FP_SIDE_W + 4;

  reg  [ NVU_FP_SIDE_W-1:0] side_sum_q;
  reg  [ NVU_FP_CMAG_W-1:0] floor_q;
  reg  [ NVU_FP_CMAG_W-1:0] trust_peak_q;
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

  // The mean of the eight noise taps of both chains always fits the width
  /* verilator lint_off UNUSEDSIGNAL */
  wire [   NVU_FP_NSUM_W:0] noise_mean;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ NVU_FP_SIDE_W-1:0] floor_ext;
  wire [ NVU_FP_SIDE_W-1:0] trust_peak_ext;

  assign noise_mean = noise_sum >> NVU_FP_STS_NLOG;
  assign floor_ext = {{(NVU_FP_SIDE_W - NVU_FP_CMAG_W) {1'b0}}, floor_q};
  assign trust_peak_ext = {{(NVU_FP_SIDE_W - NVU_FP_CMAG_W) {1'b0}}, trust_peak_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_sum_q    <= {NVU_FP_SIDE_W{1'b0}};
      floor_q       <= {NVU_FP_CMAG_W{1'b0}};
      trust_peak_q  <= {NVU_FP_CMAG_W{1'b0}};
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
      level         <= 1'b0;
    end else begin
      if (reads_done) begin
        side_sum_q   <= class_rest_q[peak_tap[NVU_FP_STS_CLASS_W-1:0]];
        floor_q      <= noise_mean[NVU_FP_CMAG_W-1:0];
        trust_peak_q <= peak;
      end

      // Constant multiples
      floor_side_q <= floor_ext * NVU_FP_SIDE_KEPT;
      floor_limit_q <= floor_ext * NVU_FP_STS_FLOOR;
      peak_forty_q <= {{(NVU_FP_TRUST_W - NVU_FP_CMAG_W) {1'b0}}, trust_peak_q} * NVU_FP_PEAK_SCALE;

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
      level <= above_floor_q && (peak_side_q >= side_prod_q);
    end
  end

endmodule
