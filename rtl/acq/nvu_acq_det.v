// ============================================================================
// nvu_acq_det.v : noise estimate, CFAR test and detection outputs
// ============================================================================
module nvu_acq_det (
    clk,
    rst_n,
    cfg_prf,
    cfg_code_len,
    cfg_acq_m,
    cfg_acq_cfar,
    seq_phase,
    seq_rx_start,
    seq_abort,
    res_end,
    res_dirty,
    res_peak,
    res_slot,
    res_time,
    res_sum,
    res_rescale,
    res_delta,
    res_first,
    acq_detect,
    acq_peak_time,
    acq_slot,
    acq_noise
);

  // Shared constants, most of them used by other units
  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_regs.vh"
  `include "nvu_rfe_defs.vh"
  `include "nvu_acq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer LONG_CODE_LEN = NVU_ACQ_LC_LONG;

  localparam integer LONG_SHIFT = $clog2(LONG_CODE_LEN + 1);
  localparam integer E_W = NVU_ACQ_NOISE_W;
  localparam integer PROD_W = E_W + NVU_ACQ_SCALE_W;
  localparam integer LC_W = NVU_ACQ_STAT_W + NVU_ACQ_SLOT_W;
  localparam integer FLOOR_W = NVU_M_W + NVU_ACQ_SLOT_W;

  input wire clk;
  input wire rst_n;
  input wire cfg_prf;
  input wire cfg_code_len;
  input wire [NVU_M_W-1:0] cfg_acq_m;
  input wire [NVU_ACQ_CFAR_W-1:0] cfg_acq_cfar;
  input wire [NVU_PHASE_W-1:0] seq_phase;
  input wire seq_rx_start;
  input wire seq_abort;
  input wire res_end;
  input wire res_dirty;
  input wire [NVU_ACQ_STAT_W-1:0] res_peak;
  input wire [NVU_ACQ_SLOT_W-1:0] res_slot;
  input wire [NVU_TIME_W-1:0] res_time;
  input wire [E_W-1:0] res_sum;
  input wire res_rescale;
  input wire [NVU_GAIN_DELTA_W-1:0] res_delta;
  input wire res_first;
  output reg acq_detect;
  output reg [NVU_TIME_W-1:0] acq_peak_time;
  output reg [NVU_ACQ_SLOT_W-1:0] acq_slot;
  output reg [E_W-1:0] acq_noise;

  reg [E_W-1:0] noise;
  reg noise_valid;
  reg need_clean;
  reg detected;
  reg armed;
  reg pending;

  // ==========================================================================
  // Products
  // ==========================================================================
  reg [NVU_ACQ_SCALE_W-1:0] step_scale;

  always @(*) begin
    case (res_delta)
      3'b100:  step_scale = 11'd128;
      3'b101:  step_scale = 11'd181;
      3'b110:  step_scale = 11'd256;
      3'b111:  step_scale = 11'd362;
      3'b001:  step_scale = 11'd724;
      3'b010:  step_scale = 11'd1024;
      3'b011:  step_scale = 11'd1448;
      default: step_scale = 11'd512;
    endcase
  end

  wire [LC_W-1:0] peak_wide = {{NVU_ACQ_SLOT_W{1'b0}}, res_peak};
  wire [LC_W-1:0] peak_long = (peak_wide << LONG_SHIFT) - peak_wide;
  wire [LC_W-1:0] peak_x31 = (peak_wide << 5) - peak_wide;
  wire [LC_W-1:0] peak_lc = cfg_code_len ? peak_long : peak_x31;

  // Noise floor F = (M N) >> 2
  wire [FLOOR_W-1:0] m_wide = {{NVU_ACQ_SLOT_W{1'b0}}, cfg_acq_m};
  wire [FLOOR_W-1:0] m_long = (m_wide << LONG_SHIFT) - m_wide;
  wire [FLOOR_W-1:0] m_x31 = (m_wide << 5) - m_wide;
  wire [FLOOR_W-1:0] m_lc = cfg_code_len ? m_long : m_x31;
  reg [FLOOR_W-1:0] noise_floor;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      noise_floor <= {FLOOR_W{1'b0}};
    end else begin
      noise_floor <= cfg_prf ? {1'b0, m_lc[FLOOR_W-1:1]} : m_lc;
    end
  end

  // The first clean round of a run is tested against its own sum
  wire [E_W-1:0] noise_ref = noise_valid ? noise : res_sum;
  wire [E_W-1:0] noise_floor_wide = {{(E_W - FLOOR_W) {1'b0}}, noise_floor};
  wire [E_W-1:0] noise_test = (noise_ref < noise_floor_wide) ? noise_floor_wide : noise_ref;

  reg [NVU_ACQ_LHS_W-1:0] lhs_s6;
  reg [NVU_ACQ_RHS_W-1:0] rhs_s6;
  // The bits below the shift are dropped by the floor
  /* verilator lint_off UNUSEDSIGNAL */
  reg [PROD_W-1:0] scaled_s6;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [E_W-1:0] sum_s6;
  reg [NVU_ACQ_SLOT_W-1:0] slot_s6;
  reg [NVU_TIME_W-1:0] time_s6;
  reg end_s6;
  reg dirty_s6;
  reg rescale_s6;
  reg first_s6;

  always @(posedge clk) begin
    lhs_s6    <= {peak_lc, 4'b0000};
    rhs_s6    <= cfg_acq_cfar * noise_test;
    scaled_s6 <= noise * step_scale;
    sum_s6    <= res_sum;
    slot_s6   <= res_slot;
    time_s6   <= res_time;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_s6     <= 1'b0;
      dirty_s6   <= 1'b0;
      rescale_s6 <= 1'b0;
      first_s6   <= 1'b0;
    end else begin
      end_s6     <= res_end;
      dirty_s6   <= res_dirty;
      rescale_s6 <= res_rescale;
      first_s6   <= res_first;
    end
  end

  // ==========================================================================
  // Noise update and detection
  // ==========================================================================
  wire [PROD_W-NVU_ACQ_SCALE_SH-1:0] scaled = scaled_s6[PROD_W-1:NVU_ACQ_SCALE_SH];
  wire scaled_over = |scaled[PROD_W-NVU_ACQ_SCALE_SH-1:E_W];
  wire signed [E_W:0] gap = $signed({1'b0, sum_s6}) - $signed({1'b0, noise});
  // The new estimate lies between the old one and the sum, so its low 24 bits are exact
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [E_W:0] gap_step = gap >>> NVU_ACQ_EMA_SHIFT;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [E_W-1:0] ema = noise + gap_step[E_W-1:0];
  wire testable = (!noise_valid || !need_clean) && armed && !detected;
  wire [NVU_ACQ_RHS_W-1:0] lhs_wide = {{(NVU_ACQ_RHS_W - NVU_ACQ_LHS_W) {1'b0}}, lhs_s6};
  wire hunting = (seq_phase == NVU_PH_RX_HUNT);
  wire pass = end_s6 && !dirty_s6 && testable && hunting && (lhs_wide > rhs_s6);

  // A detection needs two passing rounds in a row and takes its timing from
  // the second, because a round that ends just ahead of the preamble sees only
  // the correlator's look-ahead into it, whose sidelobes can pass in the wrong
  // slot. The noise floor keeps the round before it from passing on a few stray
  // requantizer steps when the channel is quiet.
  wire hit = pass && pending;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      noise         <= {E_W{1'b0}};
      noise_valid   <= 1'b0;
      need_clean    <= 1'b0;
      detected      <= 1'b0;
      armed         <= 1'b0;
      pending       <= 1'b0;
      acq_detect    <= 1'b0;
      acq_peak_time <= {NVU_TIME_W{1'b0}};
      acq_slot      <= {NVU_ACQ_SLOT_W{1'b0}};
      acq_noise     <= {E_W{1'b0}};
    end else begin
      acq_detect <= hit;
      if (hit) begin
        acq_peak_time <= time_s6;
        acq_slot      <= slot_s6;
        acq_noise     <= noise;
      end

      if (seq_rx_start) begin
        detected <= 1'b0;
      end else if (hit) begin
        detected <= 1'b1;
      end

      if (seq_rx_start || seq_abort) begin
        armed <= 1'b0;
      end else if (first_s6) begin
        armed <= 1'b1;
      end

      if (seq_rx_start || seq_abort || first_s6) begin
        pending <= 1'b0;
      end else if (end_s6) begin
        pending <= pass && !hit;
      end

      if (first_s6) begin
        noise_valid <= 1'b0;
        need_clean  <= 1'b0;
      end else if (end_s6) begin
        if (dirty_s6) begin
          need_clean <= 1'b1;
        end else if (!noise_valid) begin
          noise_valid <= 1'b1;
          need_clean  <= 1'b0;
        end else begin
          need_clean <= 1'b0;
        end
      end

      if (rescale_s6) begin
        noise <= scaled_over ? {E_W{1'b1}} : scaled[E_W-1:0];
      end else if (end_s6 && !dirty_s6) begin
        noise <= noise_valid ? ema : sum_s6;
      end
    end
  end

endmodule
