// ============================================================================
// nvu_fp_chain.v : peak, noise sum and window of one chain
// ============================================================================
module nvu_fp_chain (
    clk,
    rst_n,
    flush,
    dsp_valid,
    dsp_tap,
    dsp_i,
    dsp_q,
    dsp_done,
    win_start,
    noise_start,
    chain_done,
    chain_peak,
    chain_peak_tap,
    chain_noise_sum,
    chain_win,
    rotate,
    head_mag,
    head_i,
    head_q,
    tap_mag_valid,
    tap_mag_index,
    tap_mag
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_fp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire dsp_valid;
  input wire [NVU_TAP_W-1:0] dsp_tap;
  input wire [NVU_CIR_W-1:0] dsp_i;
  input wire [NVU_CIR_W-1:0] dsp_q;
  input wire dsp_done;
  input wire [NVU_FP_POS_W-1:0] win_start;
  input wire [NVU_FP_POS_W-1:0] noise_start;
  output reg chain_done;
  output reg [NVU_FP_MAG_W-1:0] chain_peak;
  output reg [NVU_TAP_W-1:0] chain_peak_tap;
  output reg [NVU_FP_NSUM_W-1:0] chain_noise_sum;
  output reg [NVU_FP_WIN_MAG_W-1:0] chain_win;
  input wire rotate;
  output wire [NVU_FP_MAG_W-1:0] head_mag;
  output wire [NVU_CIR_W-1:0] head_i;
  output wire [NVU_CIR_W-1:0] head_q;
  output wire tap_mag_valid;
  output wire [NVU_TAP_W-1:0] tap_mag_index;
  output wire [NVU_FP_MAG_W-1:0] tap_mag;

  // ==========================================================================
  // Tap classification
  // ==========================================================================
  localparam integer TAG_W = 2 * NVU_CIR_W + NVU_TAP_W + NVU_FP_SLOT_W + 3;

  wire signed [NVU_FP_POS_W-1:0] tap_pos;
  wire signed [NVU_FP_POS_W-1:0] win_pos;
  wire signed [NVU_FP_POS_W-1:0] noise_pos;
  wire signed [NVU_FP_POS_W-1:0] win_offset;
  wire                           tap_first;
  wire                           tap_in_noise;
  wire                           tap_in_win;
  wire        [       TAG_W-1:0] tap_tag;

  assign tap_pos = {{(NVU_FP_POS_W - NVU_TAP_W) {1'b0}}, dsp_tap};
  assign win_pos = win_start;
  assign noise_pos = noise_start;
  assign win_offset = tap_pos - win_pos;
  assign tap_first = (dsp_tap == {NVU_TAP_W{1'b0}});
  assign tap_in_noise = (tap_pos >= noise_pos) && (tap_pos < win_pos);
  assign tap_in_win = ~|win_offset[NVU_FP_POS_W-1:NVU_FP_SLOT_W];
  assign tap_tag = {
    dsp_i, dsp_q, tap_first, tap_in_noise, tap_in_win, win_offset[NVU_FP_SLOT_W-1:0], dsp_tap
  };

  // ==========================================================================
  // Magnitude
  // ==========================================================================
  wire                    mag_valid;
  wire                    mag_done;
  wire [       TAG_W-1:0] mag_tag;
  wire [NVU_FP_MAG_W-1:0] mag;

  nvu_fp_mag #(
      .TAG_W(TAG_W)
  ) u_mag (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (dsp_valid),
      .in_done  (dsp_done),
      .in_tag   (tap_tag),
      .in_i     (dsp_i),
      .in_q     (dsp_q),
      .mag_valid(mag_valid),
      .mag_done (mag_done),
      .mag_tag  (mag_tag),
      .mag      (mag)
  );

  wire                     mag_first;
  wire                     mag_in_noise;
  wire                     mag_in_win;
  wire [NVU_FP_SLOT_W-1:0] mag_slot;
  wire [    NVU_TAP_W-1:0] mag_tap;
  wire [    NVU_CIR_W-1:0] mag_i;
  wire [    NVU_CIR_W-1:0] mag_q;

  assign {mag_i, mag_q, mag_first, mag_in_noise, mag_in_win, mag_slot, mag_tap} = mag_tag;

  // ==========================================================================
  // Peak and noise sum
  // ==========================================================================
  // Tap 0 opens every despread, so it reloads the figures instead of a clear
  // after fp_done. A strict compare keeps the earliest of equal peaks.
  wire [NVU_FP_NSUM_W-1:0] mag_ext;

  assign mag_ext = {{(NVU_FP_NSUM_W - NVU_FP_MAG_W) {1'b0}}, mag};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_done      <= 1'b0;
      chain_peak      <= {NVU_FP_MAG_W{1'b0}};
      chain_peak_tap  <= {NVU_TAP_W{1'b0}};
      chain_noise_sum <= {NVU_FP_NSUM_W{1'b0}};
    end else begin
      chain_done <= mag_done & ~flush;

      if (mag_valid) begin
        if (mag_first || (mag > chain_peak)) begin
          chain_peak     <= mag;
          chain_peak_tap <= mag_tap;
        end

        if (mag_first) begin
          chain_noise_sum <= mag_in_noise ? mag_ext : {NVU_FP_NSUM_W{1'b0}};
        end else if (mag_in_noise) begin
          chain_noise_sum <= chain_noise_sum + mag_ext;
        end
      end
    end
  end

  // ==========================================================================
  // Window capture and rotation
  // ==========================================================================
  // The refinement reads the window through slot 0 while it rotates by one
  // slot per cycle. Thirty-two steps restore the original order, and taps
  // never arrive during a rotation.
  reg     [NVU_CIR_W-1:0] win_i[0:NVU_FP_WIN_TAPS-1];
  reg     [NVU_CIR_W-1:0] win_q[0:NVU_FP_WIN_TAPS-1];
  integer                 slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_win <= {NVU_FP_WIN_MAG_W{1'b0}};
      for (slot = 0; slot < NVU_FP_WIN_TAPS; slot = slot + 1) begin
        win_i[slot] <= {NVU_CIR_W{1'b0}};
        win_q[slot] <= {NVU_CIR_W{1'b0}};
      end
    end else if (rotate) begin
      chain_win <= {chain_win[NVU_FP_MAG_W-1:0], chain_win[NVU_FP_WIN_MAG_W-1:NVU_FP_MAG_W]};
      for (slot = 0; slot < NVU_FP_WIN_TAPS; slot = slot + 1) begin
        win_i[slot] <= win_i[(slot+1)%NVU_FP_WIN_TAPS];
        win_q[slot] <= win_q[(slot+1)%NVU_FP_WIN_TAPS];
      end
    end else if (mag_valid) begin
      for (slot = 0; slot < NVU_FP_WIN_TAPS; slot = slot + 1) begin
        if (mag_in_win && (mag_slot == slot[NVU_FP_SLOT_W-1:0])) begin
          chain_win[slot*NVU_FP_MAG_W+:NVU_FP_MAG_W] <= mag;
          win_i[slot] <= mag_i;
          win_q[slot] <= mag_q;
        end else if (mag_first) begin
          chain_win[slot*NVU_FP_MAG_W+:NVU_FP_MAG_W] <= {NVU_FP_MAG_W{1'b0}};
          win_i[slot] <= {NVU_CIR_W{1'b0}};
          win_q[slot] <= {NVU_CIR_W{1'b0}};
        end
      end
    end
  end

  assign head_mag      = chain_win[NVU_FP_MAG_W-1:0];
  assign head_i        = win_i[0];
  assign head_q        = win_q[0];

  assign tap_mag_valid = mag_valid;
  assign tap_mag_index = mag_tap;
  assign tap_mag       = mag;

endmodule
