// ============================================================================
// nvu_rfe.v : receive front end, one per chain
// ============================================================================
module nvu_rfe (
    clk,
    rst_n,
    adc_i,
    adc_q,
    seq_time,
    seq_phase,
    seq_rx_start,
    seq_rx_on,
    seq_frame_end,
    seq_abort,
    acq_detect,
    cfo_nco_word,
    cfo_nco_load,
    cfo_slip,
    cfo_slip_dir,
    cfo_slip_lane,
    cfg_agc_en,
    cfg_agc_init,
    cfg_agc_high,
    cfg_agc_low,
    cfg_dc_shift,
    rfe_i,
    rfe_q,
    rfe_valid,
    rfe_cyc,
    rfe_gain,
    rfe_gain_step,
    rfe_gain_delta,
    rfe_clip_cnt,
    rfe_nco_phase,
    rfe_dly_i,
    rfe_dly_q,
    rfe_dly_valid,
    rfe_dly_cyc,
    rfe_dly_slip,
    rfe_dly_slip_dir,
    rfe_dly_slip_lane
);

  // Shared constants, most of them used by other units
  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_regs.vh"
  `include "nvu_rfe_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [NVU_LANES*NVU_ADC_W-1:0] adc_i;
  input wire [NVU_LANES*NVU_ADC_W-1:0] adc_q;
  // Only the cycle bits of the time are tagged
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [NVU_TIME_W-1:0] seq_time;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [NVU_PHASE_W-1:0] seq_phase;
  input wire seq_rx_start;
  input wire seq_rx_on;
  input wire seq_frame_end;
  input wire seq_abort;
  input wire acq_detect;
  input wire [NVU_NCO_W-1:0] cfo_nco_word;
  input wire cfo_nco_load;
  input wire cfo_slip;
  input wire cfo_slip_dir;
  input wire [NVU_LANE_W-1:0] cfo_slip_lane;
  input wire cfg_agc_en;
  input wire [NVU_GAIN_W-1:0] cfg_agc_init;
  input wire [NVU_AGC_LEVEL_W-1:0] cfg_agc_high;
  input wire [NVU_AGC_LEVEL_W-1:0] cfg_agc_low;
  input wire [NVU_DC_SHIFT_W-1:0] cfg_dc_shift;
  output wire [NVU_LANES*NVU_SMP_W-1:0] rfe_i;
  output wire [NVU_LANES*NVU_SMP_W-1:0] rfe_q;
  output wire rfe_valid;
  output wire [NVU_CYC_W-1:0] rfe_cyc;
  output wire [NVU_GAIN_W-1:0] rfe_gain;
  output wire rfe_gain_step;
  output wire [NVU_GAIN_DELTA_W-1:0] rfe_gain_delta;
  output wire [NVU_COUNT_W-1:0] rfe_clip_cnt;
  output wire [NVU_NCO_W-1:0] rfe_nco_phase;
  output wire [NVU_LANES*NVU_SMP_W-1:0] rfe_dly_i;
  output wire [NVU_LANES*NVU_SMP_W-1:0] rfe_dly_q;
  output wire rfe_dly_valid;
  output wire [NVU_CYC_W-1:0] rfe_dly_cyc;
  output wire rfe_dly_slip;
  output wire rfe_dly_slip_dir;
  output wire [NVU_LANE_W-1:0] rfe_dly_slip_lane;

  // ==========================================================================
  // Input stage
  // ==========================================================================
  reg [NVU_LANES*NVU_ADC_W-1:0] adc_i_s1;
  reg [NVU_LANES*NVU_ADC_W-1:0] adc_q_s1;
  reg rx_live;
  reg valid_s1;
  reg start_s1;
  reg [NVU_PHASE_W-1:0] phase_s1;
  reg detect_s1;
  reg frame_end_s1;
  reg abort_s1;

  always @(posedge clk) begin
    adc_i_s1 <= adc_i;
    adc_q_s1 <= adc_q;
  end

  // A start cycle never carries operation samples, so every operation opens a new run
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_live      <= 1'b0;
      valid_s1     <= 1'b0;
      start_s1     <= 1'b0;
      phase_s1     <= NVU_PH_IDLE;
      detect_s1    <= 1'b0;
      frame_end_s1 <= 1'b0;
      abort_s1     <= 1'b0;
    end else begin
      if (seq_rx_start) begin
        rx_live <= 1'b1;
      end else if (seq_abort) begin
        rx_live <= 1'b0;
      end
      valid_s1     <= rx_live && seq_rx_on && !seq_abort && !seq_rx_start;
      start_s1     <= seq_rx_start;
      phase_s1     <= seq_phase;
      detect_s1    <= acq_detect;
      frame_end_s1 <= seq_frame_end;
      abort_s1     <= seq_abort;
    end
  end

  // ==========================================================================
  // Tag and valid alignment
  // ==========================================================================
  reg [NVU_RFE_LAT*NVU_CYC_W-1:0] cyc_pipe;
  reg [NVU_RFE_LAT-2:0] valid_pipe;

  always @(posedge clk) begin
    cyc_pipe <= {cyc_pipe[(NVU_RFE_LAT-1)*NVU_CYC_W-1:0], seq_time[NVU_TIME_W-1:NVU_CYC_LSB]};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= {(NVU_RFE_LAT - 1) {1'b0}};
    end else begin
      valid_pipe <= {valid_pipe[NVU_RFE_LAT-3:0], valid_s1};
    end
  end

  assign rfe_cyc   = cyc_pipe[(NVU_RFE_LAT-1)*NVU_CYC_W+:NVU_CYC_W];
  assign rfe_valid = valid_pipe[NVU_RFE_LAT-2];

  // ==========================================================================
  // Datapath
  // ==========================================================================
  wire [NVU_LANES*NVU_ROT_AW-1:0] nco_addr_s1;
  wire [ NVU_LANES*NVU_SMP_W-1:0] dc_i_s2;
  wire [ NVU_LANES*NVU_SMP_W-1:0] dc_q_s2;

  nvu_rfe_nco u_nco (
      .clk         (clk),
      .rst_n       (rst_n),
      .seq_rx_start(seq_rx_start),
      .cfo_nco_word(cfo_nco_word),
      .cfo_nco_load(cfo_nco_load),
      .nco_phase   (rfe_nco_phase),
      .nco_addr_s1 (nco_addr_s1)
  );

  nvu_rfe_dc u_dc (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_dc_shift(cfg_dc_shift),
      .dc_clear_s1 (start_s1),
      .dc_valid_s1 (valid_s1),
      .adc_i_s1    (adc_i_s1),
      .adc_q_s1    (adc_q_s1),
      .dc_i_s2     (dc_i_s2),
      .dc_q_s2     (dc_q_s2)
  );

  nvu_rfe_rot u_rot (
      .clk        (clk),
      .nco_addr_s1(nco_addr_s1),
      .dc_i_s2    (dc_i_s2),
      .dc_q_s2    (dc_q_s2),
      .rot_i_s5   (rfe_i),
      .rot_q_s5   (rfe_q)
  );

  // ==========================================================================
  // Delayed copy for the frame-timing consumers
  // ==========================================================================
  nvu_rfe_dly u_dly (
      .clk              (clk),
      .rst_n            (rst_n),
      .rfe_i            (rfe_i),
      .rfe_q            (rfe_q),
      .rfe_valid        (rfe_valid),
      .rfe_cyc          (rfe_cyc),
      .cfo_slip         (cfo_slip),
      .cfo_slip_dir     (cfo_slip_dir),
      .cfo_slip_lane    (cfo_slip_lane),
      .rfe_dly_i        (rfe_dly_i),
      .rfe_dly_q        (rfe_dly_q),
      .rfe_dly_valid    (rfe_dly_valid),
      .rfe_dly_cyc      (rfe_dly_cyc),
      .rfe_dly_slip     (rfe_dly_slip),
      .rfe_dly_slip_dir (rfe_dly_slip_dir),
      .rfe_dly_slip_lane(rfe_dly_slip_lane)
  );

  // ==========================================================================
  // AGC and clip count
  // ==========================================================================
  nvu_rfe_agc u_agc (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_agc_en    (cfg_agc_en),
      .cfg_agc_init  (cfg_agc_init),
      .cfg_agc_high  (cfg_agc_high),
      .cfg_agc_low   (cfg_agc_low),
      .adc_i_s1      (adc_i_s1),
      .adc_q_s1      (adc_q_s1),
      .valid_s1      (valid_s1),
      .start_s1      (start_s1),
      .phase_s1      (phase_s1),
      .detect_s1     (detect_s1),
      .frame_end_s1  (frame_end_s1),
      .abort_s1      (abort_s1),
      .rfe_gain      (rfe_gain),
      .rfe_gain_step (rfe_gain_step),
      .rfe_gain_delta(rfe_gain_delta),
      .rfe_clip_cnt  (rfe_clip_cnt)
  );

endmodule
