// ============================================================================
// nvu_cfo_drift.v : ppm figure, drift residual and slip commands
// ============================================================================
module nvu_cfo_drift (
    clk,
    rst_n,
    seq_frame_end,
    drift_begin,
    drift_active,
    drift_restart,
    drift_slip_en,
    drift_scale,
    drift_ref_load,
    drift_ref_low,
    drift_ref_high,
    loop_word_f,
    cfo_slip,
    cfo_slip_dir,
    cfo_slip_cnt,
    cfo_ppm,
    drift_rate,
    drift_res
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_cfo_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer PROD1_W = NVU_NCO_W + NVU_CFO_SCALE_W + 1;
  localparam integer PROD2_W = NVU_CFO_PPM_W + 16;
  localparam integer SAT_W = PROD1_W - NVU_CFO_PPM_SHIFT;
  localparam signed [SAT_W-1:0] PPM_MAX = {
    {(SAT_W - NVU_CFO_PPM_W + 1) {1'b0}}, {(NVU_CFO_PPM_W - 1) {1'b1}}
  };
  localparam signed [SAT_W-1:0] PPM_MIN = {
    {(SAT_W - NVU_CFO_PPM_W + 1) {1'b1}}, {(NVU_CFO_PPM_W - 1) {1'b0}}
  };
  localparam integer LEAD_W = NVU_CFO_RES_W + 2;
  localparam signed [NVU_CFO_RES_W-1:0] ONE_SAMPLE = 1 <<< (NVU_CFO_RES_FRAC + NVU_FRAC_W);
  localparam signed [LEAD_W-1:0] LEAD_ONE = 1;
  localparam signed [LEAD_W-1:0] LEAD_MARGIN = {{(LEAD_W - 32) {1'b0}}, NVU_CFO_MARGIN};
  localparam signed [LEAD_W-1:0] BAND = LEAD_ONE <<< (NVU_CFO_RES_FRAC + NVU_FRAC_W);
  localparam signed [LEAD_W-1:0] MARGIN = LEAD_MARGIN <<< (NVU_CFO_RES_FRAC + 1);
  localparam [NVU_CFO_HOLD_W-1:0] HOLD_START = NVU_CFO_SLIP_HOLD[NVU_CFO_HOLD_W-1:0];
  localparam signed [NVU_CFO_SLIP_CNT_W-1:0] CNT_MAX = {1'b0, {(NVU_CFO_SLIP_CNT_W - 1) {1'b1}}};
  localparam signed [NVU_CFO_SLIP_CNT_W-1:0] CNT_MIN = {1'b1, {(NVU_CFO_SLIP_CNT_W - 1) {1'b0}}};

  input wire clk;
  input wire rst_n;
  input wire seq_frame_end;
  input wire drift_begin;
  input wire drift_active;
  input wire drift_restart;
  input wire drift_slip_en;
  input wire [NVU_CFO_SCALE_W-1:0] drift_scale;
  input wire drift_ref_load;
  input wire [NVU_CFO_VAL_W-1:0] drift_ref_low;
  input wire [NVU_CFO_VAL_W-1:0] drift_ref_high;
  input wire [NVU_NCO_W-1:0] loop_word_f;
  output reg cfo_slip;
  output reg cfo_slip_dir;
  output reg [NVU_CFO_SLIP_CNT_W-1:0] cfo_slip_cnt;
  output reg [NVU_CFO_PPM_W-1:0] cfo_ppm;
  output wire [NVU_CFO_RATE_W-1:0] drift_rate;
  output wire [NVU_CFO_VAL_W-1:0] drift_res;

  // ==========================================================================
  // Offset in ppm, two stages
  // ==========================================================================
  reg signed [PROD1_W-1:0] prod1_q;
  reg signed [NVU_CFO_PPM_W-1:0] ppm_q;

  // The six bits below 2^-16 ppm only carry into the figure
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PROD1_W-1:0] ppm_wide = prod1_q >>> NVU_CFO_PPM_SHIFT;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [SAT_W-1:0] ppm_cut = ppm_wide[SAT_W-1:0];

  always @(posedge clk) begin
    prod1_q <= $signed(loop_word_f) * $signed({1'b0, drift_scale});
    if (ppm_cut > PPM_MAX) begin
      ppm_q <= PPM_MAX[NVU_CFO_PPM_W-1:0];
    end else if (ppm_cut < PPM_MIN) begin
      ppm_q <= PPM_MIN[NVU_CFO_PPM_W-1:0];
    end else begin
      ppm_q <= ppm_cut[NVU_CFO_PPM_W-1:0];
    end
  end

  // ==========================================================================
  // Drift rate per cycle, two stages
  // ==========================================================================
  reg signed [PROD2_W-1:0] prod2_q;
  reg signed [NVU_CFO_RATE_W-1:0] rate_q;

  // Only the rate bits of the product are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PROD2_W-1:0] rate_wide = prod2_q >>> NVU_CFO_DRIFT_SHIFT;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    prod2_q <= ppm_q * $signed({1'b0, NVU_CFO_DRIFT_K});
    rate_q  <= -rate_wide[NVU_CFO_RATE_W-1:0];
  end

  assign drift_rate = rate_q;

  // ==========================================================================
  // Residual and slips
  // ==========================================================================
  reg signed [NVU_CFO_RES_W-1:0] res_q;
  reg [NVU_CFO_HOLD_W-1:0] hold_q;
  reg arm_late_q;
  reg arm_early_q;

  // Twice the distance of R from the middle of the accumulated range
  wire signed [LEAD_W-1:0] res_twice = {res_q[NVU_CFO_RES_W-1], res_q, 1'b0};
  wire signed [NVU_CFO_VAL_W:0] ref_sum = $signed(
      {drift_ref_low[NVU_CFO_VAL_W-1], drift_ref_low}
  ) + $signed(
      {drift_ref_high[NVU_CFO_VAL_W-1], drift_ref_high}
  );
  wire signed [LEAD_W-1:0] ref_twice = {ref_sum[NVU_CFO_VAL_W], ref_sum, 16'h0000};
  wire signed [LEAD_W-1:0] res_lead = res_twice - ref_twice;

  wire late = arm_late_q ? (res_lead >= BAND) : (res_lead >= BAND + MARGIN);
  wire early = arm_early_q ? (res_lead <= -BAND) : (res_lead <= -BAND - MARGIN);
  wire slip_now = drift_active & drift_slip_en & ~drift_restart & (hold_q == {NVU_CFO_HOLD_W{1'b0}}) &
                  (late | early);
  wire signed [NVU_CFO_RES_W-1:0] rate_ext = {
    {(NVU_CFO_RES_W - NVU_CFO_RATE_W) {rate_q[NVU_CFO_RATE_W-1]}}, rate_q
  };
  wire signed [NVU_CFO_RES_W-1:0] slip_step = ~slip_now ? {NVU_CFO_RES_W{1'b0}} :
                                              late ? -ONE_SAMPLE : ONE_SAMPLE;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_q        <= {NVU_CFO_RES_W{1'b0}};
      hold_q       <= {NVU_CFO_HOLD_W{1'b0}};
      arm_late_q   <= 1'b1;
      arm_early_q  <= 1'b1;
      cfo_slip     <= 1'b0;
      cfo_slip_dir <= NVU_SLIP_REPEAT;
      cfo_slip_cnt <= {NVU_CFO_SLIP_CNT_W{1'b0}};
    end else if (drift_begin) begin
      res_q        <= {NVU_CFO_RES_W{1'b0}};
      hold_q       <= {NVU_CFO_HOLD_W{1'b0}};
      arm_late_q   <= 1'b1;
      arm_early_q  <= 1'b1;
      cfo_slip     <= 1'b0;
      cfo_slip_cnt <= {NVU_CFO_SLIP_CNT_W{1'b0}};
    end else begin
      cfo_slip <= slip_now;
      if (slip_now) begin
        cfo_slip_dir <= late ? NVU_SLIP_REPEAT : NVU_SLIP_SKIP;
        hold_q       <= HOLD_START;
        if (late && $signed(cfo_slip_cnt) != CNT_MAX) cfo_slip_cnt <= cfo_slip_cnt + 1'b1;
        if (early && $signed(cfo_slip_cnt) != CNT_MIN) cfo_slip_cnt <= cfo_slip_cnt - 1'b1;
      end else if (hold_q != {NVU_CFO_HOLD_W{1'b0}}) begin
        hold_q <= hold_q - 1'b1;
      end
      if (drift_restart) cfo_slip_cnt <= {NVU_CFO_SLIP_CNT_W{1'b0}};
      if (drift_active) res_q <= res_q + rate_ext + slip_step;

      // A slip moves the opposite threshold out by the margin until R is back inside the band
      if (drift_ref_load) begin
        arm_late_q  <= 1'b1;
        arm_early_q <= 1'b1;
      end else if (slip_now) begin
        if (late) arm_early_q <= 1'b0;
        if (early) arm_late_q <= 1'b0;
      end else begin
        if (res_lead >= MARGIN - BAND) arm_early_q <= 1'b1;
        if (res_lead <= BAND - MARGIN) arm_late_q <= 1'b1;
      end
    end
  end

  assign drift_res = res_q[NVU_CFO_RES_W-1-:NVU_CFO_VAL_W];

  // ==========================================================================
  // Frame-end figure
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfo_ppm <= {NVU_CFO_PPM_W{1'b0}};
    end else if (seq_frame_end) begin
      cfo_ppm <= ppm_q;
    end
  end

endmodule
