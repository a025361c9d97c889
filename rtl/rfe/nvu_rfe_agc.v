// ============================================================================
// nvu_rfe_agc.v : AGC loop, gain-step signalling and clip counter
// ============================================================================
module nvu_rfe_agc (
    clk,
    rst_n,
    cfg_agc_en,
    cfg_agc_init,
    cfg_agc_high,
    cfg_agc_low,
    adc_i_s1,
    adc_q_s1,
    valid_s1,
    start_s1,
    phase_s1,
    detect_s1,
    frame_end_s1,
    abort_s1,
    rfe_gain,
    rfe_gain_step,
    rfe_gain_delta,
    rfe_clip_cnt
);

  // Shared constants, most of them used by other units
  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_regs.vh"
  `include "nvu_rfe_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire cfg_agc_en;
  input wire [NVU_GAIN_W-1:0] cfg_agc_init;
  input wire [NVU_AGC_LEVEL_W-1:0] cfg_agc_high;
  input wire [NVU_AGC_LEVEL_W-1:0] cfg_agc_low;
  input wire [NVU_LANES*NVU_ADC_W-1:0] adc_i_s1;
  input wire [NVU_LANES*NVU_ADC_W-1:0] adc_q_s1;
  input wire valid_s1;
  input wire start_s1;
  input wire [NVU_PHASE_W-1:0] phase_s1;
  input wire detect_s1;
  input wire frame_end_s1;
  input wire abort_s1;
  output reg [NVU_GAIN_W-1:0] rfe_gain;
  output wire rfe_gain_step;
  output wire [NVU_GAIN_DELTA_W-1:0] rfe_gain_delta;
  output reg [NVU_COUNT_W-1:0] rfe_clip_cnt;

  localparam [NVU_ADC_W-1:0] ADC_POS_FULL = {1'b0, {(NVU_ADC_W - 1) {1'b1}}};
  localparam [NVU_ADC_W-1:0] ADC_NEG_FULL = {1'b1, {(NVU_ADC_W - 1) {1'b0}}};
  localparam [NVU_GAIN_W-1:0] GAIN_RST = NVU_AGC_GAIN_RST[NVU_GAIN_W-1:0];
  localparam [NVU_GAIN_W-1:0] GAIN_MAX = NVU_AGC_GAIN_MAX[NVU_GAIN_W-1:0];
  localparam [NVU_AGC_HOLD_W-1:0] HOLD_LOAD = NVU_AGC_HOLD[NVU_AGC_HOLD_W-1:0];
  localparam integer WIN_LAST_INT = NVU_AGC_WIN - 1;
  localparam [NVU_AGC_WIN_W-1:0] WIN_LAST = WIN_LAST_INT[NVU_AGC_WIN_W-1:0];
  localparam [NVU_GAIN_DELTA_W-1:0] DELTA_UP = 1;
  localparam [NVU_GAIN_DELTA_W-1:0] DELTA_DOWN = {NVU_GAIN_DELTA_W{1'b1}};
  localparam [NVU_COUNT_W-1:0] CLIP_MAX = {NVU_COUNT_W{1'b1}};
  localparam integer CTRL_W = NVU_PHASE_W + 5;

  function [NVU_AGC_LVL_W-1:0] larger;
    input [NVU_AGC_LVL_W-1:0] first;
    input [NVU_AGC_LVL_W-1:0] second;
    begin
      larger = (second > first) ? second : first;
    end
  endfunction

  // ==========================================================================
  // Lane magnitudes and clip flags
  // ==========================================================================
  reg [NVU_LANES*NVU_AGC_LVL_W-1:0] lane_lvl_s2;
  reg [NVU_LANES-1:0] lane_clip_s2;
  reg [CTRL_W-1:0] ctrl_s2;

  genvar k;
  generate
    for (k = 0; k < NVU_LANES; k = k + 1) begin : g_lane
      wire [NVU_ADC_W-1:0] adc_i = adc_i_s1[k*NVU_ADC_W+:NVU_ADC_W];
      wire [NVU_ADC_W-1:0] adc_q = adc_q_s1[k*NVU_ADC_W+:NVU_ADC_W];
      wire clip_i = (adc_i == ADC_POS_FULL) || (adc_i == ADC_NEG_FULL);
      wire clip_q = (adc_q == ADC_POS_FULL) || (adc_q == ADC_NEG_FULL);
      wire [NVU_AGC_LVL_W-1:0] mag_i = adc_i[NVU_ADC_W-1] ? -adc_i : adc_i;
      wire [NVU_AGC_LVL_W-1:0] mag_q = adc_q[NVU_ADC_W-1] ? -adc_q : adc_q;

      always @(posedge clk) begin
        lane_lvl_s2[k*NVU_AGC_LVL_W+:NVU_AGC_LVL_W] <= (mag_q > mag_i) ? mag_q : mag_i;
        lane_clip_s2[k] <= clip_i || clip_q;
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_s2 <= {CTRL_W{1'b0}};
    end else begin
      ctrl_s2 <= {valid_s1, start_s1, phase_s1, detect_s1, frame_end_s1, abort_s1};
    end
  end

  // ==========================================================================
  // Cycle level and clip count
  // ==========================================================================
  reg [NVU_AGC_LVL_W-1:0] lvl_s3;
  reg [NVU_CLIP_LANE_W-1:0] clip_lanes_s3;
  reg [CTRL_W-1:0] ctrl_s3;
  reg [NVU_CLIP_LANE_W-1:0] clip_lanes_next;
  wire [NVU_AGC_LVL_W-1:0] lvl_next;
  integer lane;

  always @(*) begin
    clip_lanes_next = {NVU_CLIP_LANE_W{1'b0}};
    for (lane = 0; lane < NVU_LANES; lane = lane + 1) begin
      clip_lanes_next = clip_lanes_next + {{(NVU_CLIP_LANE_W - 1) {1'b0}}, lane_clip_s2[lane]};
    end
  end

  // Balanced maximum over the lanes
  wire [4*NVU_AGC_LVL_W-1:0] lvl_pair;
  wire [2*NVU_AGC_LVL_W-1:0] lvl_quad;

  generate
    for (k = 0; k < 4; k = k + 1) begin : g_pair
      assign lvl_pair[k*NVU_AGC_LVL_W+:NVU_AGC_LVL_W] = larger(
          lane_lvl_s2[(2*k)*NVU_AGC_LVL_W+:NVU_AGC_LVL_W],
          lane_lvl_s2[(2*k+1)*NVU_AGC_LVL_W+:NVU_AGC_LVL_W]
      );
    end
    for (k = 0; k < 2; k = k + 1) begin : g_quad
      assign lvl_quad[k*NVU_AGC_LVL_W+:NVU_AGC_LVL_W] = larger(
          lvl_pair[(2*k)*NVU_AGC_LVL_W+:NVU_AGC_LVL_W],
          lvl_pair[(2*k+1)*NVU_AGC_LVL_W+:NVU_AGC_LVL_W]
      );
    end
  endgenerate

  assign lvl_next = larger(lvl_quad[NVU_AGC_LVL_W-1:0], lvl_quad[2*NVU_AGC_LVL_W-1:NVU_AGC_LVL_W]);

  always @(posedge clk) begin
    lvl_s3        <= lvl_next;
    clip_lanes_s3 <= clip_lanes_next;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_s3 <= {CTRL_W{1'b0}};
    end else begin
      ctrl_s3 <= ctrl_s2;
    end
  end

  wire valid_s3 = ctrl_s3[CTRL_W-1];
  wire start_s3 = ctrl_s3[CTRL_W-2];
  wire [NVU_PHASE_W-1:0] phase_s3 = ctrl_s3[3+:NVU_PHASE_W];
  wire detect_s3 = ctrl_s3[2];
  wire frame_end_s3 = ctrl_s3[1];
  wire abort_s3 = ctrl_s3[0];

  wire [NVU_COUNT_W:0] clip_lanes_wide = {
    {(NVU_COUNT_W + 1 - NVU_CLIP_LANE_W) {1'b0}}, clip_lanes_s3
  };
  wire [NVU_COUNT_W:0] clip_sum = {1'b0, rfe_clip_cnt} + clip_lanes_wide;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rfe_clip_cnt <= {NVU_COUNT_W{1'b0}};
    end else if (start_s3) begin
      rfe_clip_cnt <= {NVU_COUNT_W{1'b0}};
    end else if (valid_s3) begin
      rfe_clip_cnt <= clip_sum[NVU_COUNT_W] ? CLIP_MAX : clip_sum[NVU_COUNT_W-1:0];
    end
  end

  // ==========================================================================
  // Gain loop
  // ==========================================================================
  reg [NVU_AGC_HOLD_W-1:0] agc_hold;
  reg [NVU_AGC_WIN_W-1:0] agc_count;
  reg [NVU_AGC_LVL_W-1:0] agc_peak;
  reg agc_frozen;
  reg [NVU_RFE_STEP_DLY:0] step_pipe;
  reg [NVU_RFE_STEP_DLY:0] down_pipe;

  wire [NVU_AGC_LVL_W-1:0] peak_now = (agc_count == 0) ? lvl_s3 : larger(agc_peak, lvl_s3);
  wire window_close = valid_s3 && (agc_hold == 0) && (agc_count == WIN_LAST);
  wire step_allowed = cfg_agc_en && (phase_s3 == NVU_PH_RX_HUNT) && !agc_frozen && !detect_s3;
  wire want_down = peak_now > {1'b0, cfg_agc_high};
  wire want_up = peak_now < {1'b0, cfg_agc_low};
  wire step_down = window_close && step_allowed && want_down && (rfe_gain != 0);
  wire step_up = window_close && step_allowed && !want_down && want_up && (rfe_gain != GAIN_MAX);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rfe_gain   <= GAIN_RST;
      agc_hold   <= {NVU_AGC_HOLD_W{1'b0}};
      agc_count  <= {NVU_AGC_WIN_W{1'b0}};
      agc_peak   <= {NVU_AGC_LVL_W{1'b0}};
      agc_frozen <= 1'b0;
    end else if (start_s3) begin
      rfe_gain   <= cfg_agc_init;
      agc_hold   <= HOLD_LOAD;
      agc_count  <= {NVU_AGC_WIN_W{1'b0}};
      agc_frozen <= 1'b0;
    end else begin
      if (valid_s3) begin
        if (agc_hold != 0) begin
          agc_hold <= agc_hold - 1'b1;
        end else begin
          agc_peak  <= peak_now;
          agc_count <= agc_count + 1'b1;
        end
      end
      if (step_down) begin
        rfe_gain <= rfe_gain - 1'b1;
        agc_hold <= HOLD_LOAD;
      end else if (step_up) begin
        rfe_gain <= rfe_gain + 1'b1;
        agc_hold <= HOLD_LOAD;
      end
      if (frame_end_s3 || abort_s3) begin
        agc_frozen <= 1'b0;
      end else if (detect_s3) begin
        agc_frozen <= 1'b1;
      end
    end
  end

  // Step reaches the output with the first samples at the new gain
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_pipe <= {(NVU_RFE_STEP_DLY + 1) {1'b0}};
      down_pipe <= {(NVU_RFE_STEP_DLY + 1) {1'b0}};
    end else begin
      step_pipe <= {step_pipe[NVU_RFE_STEP_DLY-1:0], step_down || step_up};
      down_pipe <= {down_pipe[NVU_RFE_STEP_DLY-1:0], step_down};
    end
  end

  assign rfe_gain_step = step_pipe[NVU_RFE_STEP_DLY];
  assign rfe_gain_delta = !step_pipe[NVU_RFE_STEP_DLY] ? {NVU_GAIN_DELTA_W{1'b0}} :
                          down_pipe[NVU_RFE_STEP_DLY] ? DELTA_DOWN : DELTA_UP;

endmodule
