// ============================================================================
// nvu_rfe_dc.v : first-order DC removal loop
// ============================================================================
module nvu_rfe_dc (
    clk,
    rst_n,
    cfg_dc_shift,
    dc_clear_s1,
    dc_valid_s1,
    adc_i_s1,
    adc_q_s1,
    dc_i_s2,
    dc_q_s2
);

  // Shared constants, most of them used by other units
  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_regs.vh"
  `include "nvu_rfe_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [NVU_DC_SHIFT_W-1:0] cfg_dc_shift;
  input wire dc_clear_s1;
  input wire dc_valid_s1;
  input wire [NVU_LANES*NVU_ADC_W-1:0] adc_i_s1;
  input wire [NVU_LANES*NVU_ADC_W-1:0] adc_q_s1;
  output wire [NVU_LANES*NVU_SMP_W-1:0] dc_i_s2;
  output wire [NVU_LANES*NVU_SMP_W-1:0] dc_q_s2;

  localparam integer DC_INT_W = NVU_DC_ACC_W - NVU_DC_FRAC;
  localparam [NVU_DC_SHIFT_W-1:0] INC_SHIFT = NVU_DC_INC_SHIFT[NVU_DC_SHIFT_W-1:0];

  reg dc_valid_s2;
  reg dc_valid_s3;

  function [NVU_DC_PAIR_W-1:0] quad_sum;
    input [4*NVU_SMP_W-1:0] samples;
    integer i;
    begin
      quad_sum = {NVU_DC_PAIR_W{1'b0}};
      for (i = 0; i < 4; i = i + 1) begin
        quad_sum = quad_sum + {{(NVU_DC_PAIR_W - NVU_SMP_W) {samples[i*NVU_SMP_W+NVU_SMP_W-1]}},
                               samples[i*NVU_SMP_W+:NVU_SMP_W]};
      end
    end
  endfunction

  // One loop per component
  genvar c;
  generate
    for (c = 0; c < 2; c = c + 1) begin : g_comp
      wire [NVU_LANES*NVU_ADC_W-1:0] adc_s1 = (c == 0) ? adc_i_s1 : adc_q_s1;
      reg  [NVU_LANES*NVU_SMP_W-1:0] corr_s2;
      reg  [      NVU_DC_PAIR_W-1:0] half_lo_s3;
      reg  [      NVU_DC_PAIR_W-1:0] half_hi_s3;
      reg  [       NVU_DC_INC_W-1:0] inc_s4;
      reg  [       NVU_DC_ACC_W-1:0] dc_acc;

      wire [           DC_INT_W-1:0] dc_est = dc_acc[NVU_DC_ACC_W-1:NVU_DC_FRAC];
      wire [       NVU_DC_SUM_W-1:0] sum_s3;
      wire [       NVU_DC_INC_W-1:0] inc_next;
      wire [       NVU_DC_ACC_W+1:0] acc_wide;
      wire [NVU_LANES*NVU_SMP_W-1:0] corr_next;

      // Corrected samples, in half ADC steps
      genvar k;
      for (k = 0; k < NVU_LANES; k = k + 1) begin : g_lane
        wire [NVU_ADC_W-1:0] adc = adc_s1[k*NVU_ADC_W+:NVU_ADC_W];

        assign corr_next[k*NVU_SMP_W+:NVU_SMP_W] =
            {adc[NVU_ADC_W-1], adc, 1'b0} - {dc_est[DC_INT_W-1], dc_est};
      end

      always @(posedge clk) begin
        corr_s2 <= corr_next;
      end

      // Sum of the eight lanes
      always @(posedge clk) begin
        half_lo_s3 <= quad_sum(corr_s2[4*NVU_SMP_W-1:0]);
        half_hi_s3 <= quad_sum(corr_s2[8*NVU_SMP_W-1:4*NVU_SMP_W]);
      end

      // Loop increment and accumulator
      assign sum_s3 = {half_lo_s3[NVU_DC_PAIR_W-1], half_lo_s3} +
                      {half_hi_s3[NVU_DC_PAIR_W-1], half_hi_s3};
      assign inc_next = {{(NVU_DC_INC_W - NVU_DC_SUM_W) {sum_s3[NVU_DC_SUM_W-1]}}, sum_s3}
                        << (INC_SHIFT - cfg_dc_shift);
      assign acc_wide = {{2{dc_acc[NVU_DC_ACC_W-1]}}, dc_acc} + {inc_s4[NVU_DC_INC_W-1], inc_s4};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          inc_s4 <= {NVU_DC_INC_W{1'b0}};
          dc_acc <= {NVU_DC_ACC_W{1'b0}};
        end else if (dc_clear_s1) begin
          inc_s4 <= {NVU_DC_INC_W{1'b0}};
          dc_acc <= {NVU_DC_ACC_W{1'b0}};
        end else begin
          inc_s4 <= dc_valid_s3 ? inc_next : {NVU_DC_INC_W{1'b0}};
          if (acc_wide[NVU_DC_ACC_W+1] && !(&acc_wide[NVU_DC_ACC_W:NVU_DC_ACC_W-1])) begin
            dc_acc <= {1'b1, {(NVU_DC_ACC_W - 1) {1'b0}}};
          end else if (!acc_wide[NVU_DC_ACC_W+1] && (|acc_wide[NVU_DC_ACC_W:NVU_DC_ACC_W-1])) begin
            dc_acc <= {1'b0, {(NVU_DC_ACC_W - 1) {1'b1}}};
          end else begin
            dc_acc <= acc_wide[NVU_DC_ACC_W-1:0];
          end
        end
      end

      if (c == 0) begin : g_out_i
        assign dc_i_s2 = corr_s2;
      end else begin : g_out_q
        assign dc_q_s2 = corr_s2;
      end
    end
  endgenerate

  // Sample validity along the loop
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_valid_s2 <= 1'b0;
      dc_valid_s3 <= 1'b0;
    end else begin
      dc_valid_s2 <= dc_valid_s1;
      dc_valid_s3 <= dc_valid_s2 && !dc_clear_s1;
    end
  end

endmodule
