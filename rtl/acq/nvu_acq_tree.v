// ============================================================================
// nvu_acq_tree.v : one correlator output, ternary adder tree
// ============================================================================
module nvu_acq_tree (
    clk,
    spread_two,
    code_pos,
    code_neg,
    window,
    tree_sum_s4
);

  // Shared constants, most of them used by other units
  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_acq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer LANE = 0;
  parameter integer TERMS = NVU_ACQ_TERMS;
  parameter integer WIN_CYC = NVU_ACQ_WIN_CYC;

  // The stages keep their full size. Terms past TERMS are constant zero and are
  // removed by synthesis.
  localparam integer WIN_SMP = WIN_CYC * NVU_LANES;
  localparam integer S1_W = NVU_ACQ_Q_W + 2;
  localparam integer S2_W = S1_W + 2;
  localparam integer S3_W = S2_W + 2;
  localparam integer S1_N = NVU_ACQ_TERMS / 4;
  localparam integer S2_N = S1_N / 4;
  localparam integer S3_N = S2_N / 4;

  input wire clk;
  input wire spread_two;
  input wire [TERMS-1:0] code_pos;
  input wire [TERMS-1:0] code_neg;
  // The lowest lanes never reach the top of the window
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [WIN_SMP*NVU_ACQ_Q_W-1:0] window;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg [NVU_ACQ_SUM_W-1:0] tree_sum_s4;

  // ==========================================================================
  // Ternary terms and first stage
  // ==========================================================================
  reg [NVU_ACQ_TERMS*S1_W-1:0] term;
  reg [S1_N*S1_W-1:0] part_next_s1;
  reg [S1_N*S1_W-1:0] part_s1;
  reg [NVU_ACQ_Q_W-1:0] sample;
  integer i;

  always @(*) begin
    for (i = 0; i < NVU_ACQ_TERMS; i = i + 1) begin
      sample = {NVU_ACQ_Q_W{1'b0}};
      term[i*S1_W+:S1_W] = {S1_W{1'b0}};
      if (i < TERMS) begin
        if (LANE + 4 * i < WIN_SMP) begin
          sample = spread_two ? window[(LANE+2*i)*NVU_ACQ_Q_W+:NVU_ACQ_Q_W]
                              : window[(LANE+4*i)*NVU_ACQ_Q_W+:NVU_ACQ_Q_W];
        end else begin
          sample = window[(LANE+2*i)*NVU_ACQ_Q_W+:NVU_ACQ_Q_W];
        end
        if (code_pos[i]) begin
          term[i*S1_W+:S1_W] = {{(S1_W - NVU_ACQ_Q_W) {sample[NVU_ACQ_Q_W-1]}}, sample};
        end else if (code_neg[i]) begin
          term[i*S1_W+:S1_W] = -{{(S1_W - NVU_ACQ_Q_W) {sample[NVU_ACQ_Q_W-1]}}, sample};
        end
      end
    end
    for (i = 0; i < S1_N; i = i + 1) begin
      part_next_s1[i*S1_W+:S1_W] = term[(4*i)*S1_W+:S1_W] + term[(4*i+1)*S1_W+:S1_W] +
                                   term[(4*i+2)*S1_W+:S1_W] + term[(4*i+3)*S1_W+:S1_W];
    end
  end

  always @(posedge clk) begin
    part_s1 <= part_next_s1;
  end

  // ==========================================================================
  // Later stages
  // ==========================================================================
  reg [S2_N*S2_W-1:0] part_next_s2;
  reg [S2_N*S2_W-1:0] part_s2;
  reg [S3_N*S3_W-1:0] part_next_s3;
  reg [S3_N*S3_W-1:0] part_s3;

  function [S2_W-1:0] widen1;
    input [S1_W-1:0] value;
    begin
      widen1 = {{2{value[S1_W-1]}}, value};
    end
  endfunction

  function [S3_W-1:0] widen2;
    input [S2_W-1:0] value;
    begin
      widen2 = {{2{value[S2_W-1]}}, value};
    end
  endfunction

  always @(*) begin
    for (i = 0; i < S2_N; i = i + 1) begin
      part_next_s2[i*S2_W+:S2_W] = widen1(part_s1[(4*i)*S1_W+:S1_W]) +
          widen1(part_s1[(4*i+1)*S1_W+:S1_W]) + widen1(part_s1[(4*i+2)*S1_W+:S1_W]) +
          widen1(part_s1[(4*i+3)*S1_W+:S1_W]);
    end
    for (i = 0; i < S3_N; i = i + 1) begin
      part_next_s3[i*S3_W+:S3_W] = widen2(part_s2[(4*i)*S2_W+:S2_W]) +
          widen2(part_s2[(4*i+1)*S2_W+:S2_W]) + widen2(part_s2[(4*i+2)*S2_W+:S2_W]) +
          widen2(part_s2[(4*i+3)*S2_W+:S2_W]);
    end
  end

  always @(posedge clk) begin
    part_s2 <= part_next_s2;
    part_s3 <= part_next_s3;
    tree_sum_s4 <= {part_s3[S3_W-1], part_s3[S3_W-1:0]} +
                   {part_s3[2*S3_W-1], part_s3[2*S3_W-1:S3_W]};
  end

endmodule
