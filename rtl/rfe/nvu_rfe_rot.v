// ============================================================================
// nvu_rfe_rot.v : eight-lane phase rotator
// ============================================================================
module nvu_rfe_rot (
    clk,
    nco_addr_s1,
    dc_i_s2,
    dc_q_s2,
    rot_i_s5,
    rot_q_s5
);

  // Shared constants, most of them used by other units
  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_rfe_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire [NVU_LANES*NVU_ROT_AW-1:0] nco_addr_s1;
  input wire [NVU_LANES*NVU_SMP_W-1:0] dc_i_s2;
  input wire [NVU_LANES*NVU_SMP_W-1:0] dc_q_s2;
  output reg [NVU_LANES*NVU_SMP_W-1:0] rot_i_s5;
  output reg [NVU_LANES*NVU_SMP_W-1:0] rot_q_s5;

  localparam integer QUARTER_W = NVU_ROT_AW - 2;
  localparam [NVU_ROT_AW-1:0] QUARTER_TURN = 1 << QUARTER_W;
  localparam [NVU_ROT_IDX_W-1:0] QUARTER_END = 1 << QUARTER_W;
  localparam integer FULL_W = 2 * NVU_ROT_CW;
  localparam integer ROUND_W = NVU_ROT_SUM_W - NVU_ROT_SHIFT;
  localparam signed [NVU_ROT_SUM_W-1:0] ROUND_HALF = 1 << (NVU_ROT_SHIFT - 1);
  localparam signed [ROUND_W-1:0] OUT_MAX = (1 << (NVU_SMP_W - 1)) - 1;
  localparam signed [ROUND_W-1:0] OUT_MIN = -(1 << (NVU_SMP_W - 1));

  genvar k;
  genvar f;
  generate
    for (k = 0; k < NVU_LANES; k = k + 1) begin : g_lane
      wire [NVU_ROT_AW-1:0] addr = nco_addr_s1[k*NVU_ROT_AW+:NVU_ROT_AW];
      wire [NVU_ROT_CW-1:0] coef_next[0:1];
      reg signed [NVU_ROT_CW-1:0] cos_s2;
      reg signed [NVU_ROT_CW-1:0] sin_s2;
      reg signed [NVU_ROT_PROD_W-1:0] ic_s3;
      reg signed [NVU_ROT_PROD_W-1:0] qs_s3;
      reg signed [NVU_ROT_PROD_W-1:0] qc_s3;
      reg signed [NVU_ROT_PROD_W-1:0] is_s3;
      reg signed [NVU_ROT_SUM_W-1:0] sum_i_s4;
      reg signed [NVU_ROT_SUM_W-1:0] sum_q_s4;

      // Cosine (f = 0) and sine (f = 1) from the quarter-wave table
      for (f = 0; f < 2; f = f + 1) begin : g_func
        wire [NVU_ROT_AW-1:0] angle = (f == 0) ? addr + QUARTER_TURN : addr;
        wire [NVU_ROT_IDX_W-1:0] offset = {1'b0, angle[QUARTER_W-1:0]};
        wire [NVU_ROT_IDX_W-1:0] rom_index = angle[QUARTER_W] ? QUARTER_END - offset : offset;
        wire [NVU_ROT_TAB_W-1:0] rom_value;
        wire [NVU_ROT_CW-1:0] magnitude = {1'b0, rom_value};

        nvu_rfe_sin_rom u_rom (
            .rom_index(rom_index),
            .rom_value(rom_value)
        );

        assign coef_next[f] = angle[NVU_ROT_AW-1] ? -magnitude : magnitude;
      end

      always @(posedge clk) begin
        cos_s2 <= coef_next[0];
        sin_s2 <= coef_next[1];
      end

      // Products
      wire signed [NVU_SMP_W-1:0] y_i = dc_i_s2[k*NVU_SMP_W+:NVU_SMP_W];
      wire signed [NVU_SMP_W-1:0] y_q = dc_q_s2[k*NVU_SMP_W+:NVU_SMP_W];
      // Coefficients stay within +-511, so the top product bit is a copy of the sign
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [FULL_W-1:0] ic_full = y_i * cos_s2;
      wire signed [FULL_W-1:0] qs_full = y_q * sin_s2;
      wire signed [FULL_W-1:0] qc_full = y_q * cos_s2;
      wire signed [FULL_W-1:0] is_full = y_i * sin_s2;
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        ic_s3 <= ic_full[NVU_ROT_PROD_W-1:0];
        qs_s3 <= qs_full[NVU_ROT_PROD_W-1:0];
        qc_s3 <= qc_full[NVU_ROT_PROD_W-1:0];
        is_s3 <= is_full[NVU_ROT_PROD_W-1:0];
      end

      // Sums
      always @(posedge clk) begin
        sum_i_s4 <= ic_s3 + qs_s3;
        sum_q_s4 <= qc_s3 - is_s3;
      end

      // Round half up and saturate
      // The bits below the shift only carry into the rounded value
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [NVU_ROT_SUM_W-1:0] bias_i = sum_i_s4 + ROUND_HALF;
      wire signed [NVU_ROT_SUM_W-1:0] bias_q = sum_q_s4 + ROUND_HALF;
      /* verilator lint_on UNUSEDSIGNAL */
      wire signed [ROUND_W-1:0] round_i = bias_i[NVU_ROT_SUM_W-1:NVU_ROT_SHIFT];
      wire signed [ROUND_W-1:0] round_q = bias_q[NVU_ROT_SUM_W-1:NVU_ROT_SHIFT];

      always @(posedge clk) begin
        if (round_i > OUT_MAX) begin
          rot_i_s5[k*NVU_SMP_W+:NVU_SMP_W] <= OUT_MAX[NVU_SMP_W-1:0];
        end else if (round_i < OUT_MIN) begin
          rot_i_s5[k*NVU_SMP_W+:NVU_SMP_W] <= OUT_MIN[NVU_SMP_W-1:0];
        end else begin
          rot_i_s5[k*NVU_SMP_W+:NVU_SMP_W] <= round_i[NVU_SMP_W-1:0];
        end
        if (round_q > OUT_MAX) begin
          rot_q_s5[k*NVU_SMP_W+:NVU_SMP_W] <= OUT_MAX[NVU_SMP_W-1:0];
        end else if (round_q < OUT_MIN) begin
          rot_q_s5[k*NVU_SMP_W+:NVU_SMP_W] <= OUT_MIN[NVU_SMP_W-1:0];
        end else begin
          rot_q_s5[k*NVU_SMP_W+:NVU_SMP_W] <= round_q[NVU_SMP_W-1:0];
        end
      end
    end
  endgenerate

endmodule
