// ============================================================================
// nvu_fp_cordic.v : pipelined vectoring CORDIC, 2^16 per turn
// ============================================================================
module nvu_fp_cordic (
    clk,
    rst_n,
    flush,
    in_valid,
    in_x,
    in_y,
    out_valid,
    out_angle
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_fp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire in_valid;
  input signed [NVU_FP_CORDIC_W-1:0] in_x;
  input signed [NVU_FP_CORDIC_W-1:0] in_y;
  output wire out_valid;
  output wire [NVU_FP_ANGLE_W-1:0] out_angle;

  localparam integer STAGES = NVU_FP_CORDIC_STEPS + 1;

  reg                              valid_q[0:STAGES-1];
  reg signed [NVU_FP_CORDIC_W-1:0] x_q    [0:STAGES-1];
  reg signed [NVU_FP_CORDIC_W-1:0] y_q    [0:STAGES-1];
  reg        [ NVU_FP_ANGLE_W-1:0] angle_q[0:STAGES-1];

  // ==========================================================================
  // Half-plane fold
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q[0] <= 1'b0;
      x_q[0]     <= {NVU_FP_CORDIC_W{1'b0}};
      y_q[0]     <= {NVU_FP_CORDIC_W{1'b0}};
      angle_q[0] <= {NVU_FP_ANGLE_W{1'b0}};
    end else begin
      valid_q[0] <= in_valid & ~flush;
      if (in_x < 0) begin
        x_q[0]     <= -in_x;
        y_q[0]     <= -in_y;
        angle_q[0] <= 16'h8000;
      end else begin
        x_q[0]     <= in_x;
        y_q[0]     <= in_y;
        angle_q[0] <= {NVU_FP_ANGLE_W{1'b0}};
      end
    end
  end

  // ==========================================================================
  // Rotation steps
  // ==========================================================================
  genvar step;

  generate
    for (step = 0; step < NVU_FP_CORDIC_STEPS; step = step + 1) begin : g_step
      wire signed [NVU_FP_CORDIC_W-1:0] x_shift;
      wire signed [NVU_FP_CORDIC_W-1:0] y_shift;
      wire        [ NVU_FP_ANGLE_W-1:0] step_angle;

      assign x_shift    = x_q[step] >>> step;
      assign y_shift    = y_q[step] >>> step;
      assign step_angle = NVU_FP_ATAN[step*NVU_FP_ANGLE_W+:NVU_FP_ANGLE_W];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q[step+1] <= 1'b0;
          x_q[step+1]     <= {NVU_FP_CORDIC_W{1'b0}};
          y_q[step+1]     <= {NVU_FP_CORDIC_W{1'b0}};
          angle_q[step+1] <= {NVU_FP_ANGLE_W{1'b0}};
        end else begin
          valid_q[step+1] <= valid_q[step] & ~flush;
          if (y_q[step] >= 0) begin
            x_q[step+1]     <= x_q[step] + y_shift;
            y_q[step+1]     <= y_q[step] - x_shift;
            angle_q[step+1] <= angle_q[step] + step_angle;
          end else begin
            x_q[step+1]     <= x_q[step] - y_shift;
            y_q[step+1]     <= y_q[step] + x_shift;
            angle_q[step+1] <= angle_q[step] - step_angle;
          end
        end
      end
    end
  endgenerate

  assign out_valid = valid_q[STAGES-1];
  assign out_angle = angle_q[STAGES-1];

endmodule
