// ============================================================================
// nvu_cfo_cordic.v : pipelined vectoring CORDIC for phase angles
// ============================================================================
module nvu_cfo_cordic (
    clk,
    rst_n,
    flush,
    in_valid,
    in_tag,
    in_x,
    in_y,
    out_valid,
    out_tag,
    out_angle,
    out_mag
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_cfo_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TAG_W = 2;
  localparam integer STAGES = NVU_CFO_ITER + 1;
  localparam [NVU_CFO_Z_W-1:0] HALF_TURN = 1 << (NVU_CFO_Z_W - 1);
  localparam [NVU_CFO_Z_W-1:0] ROUND_HALF = 1 << (NVU_CFO_Z_W - NVU_CFO_ANG_W - 1);

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire in_valid;
  input wire [TAG_W-1:0] in_tag;
  input wire [NVU_CFO_IN_W-1:0] in_x;
  input wire [NVU_CFO_IN_W-1:0] in_y;
  output reg out_valid;
  output reg [TAG_W-1:0] out_tag;
  output reg [NVU_CFO_ANG_W-1:0] out_angle;
  output reg [NVU_CFO_XY_W-2:0] out_mag;

  // Arctangent table, 2^20 per turn
  function automatic [NVU_CFO_Z_W-1:0] atan_step;
    input integer i;
    begin
      case (i)
        0:       atan_step = 20'd131072;
        1:       atan_step = 20'd77376;
        2:       atan_step = 20'd40884;
        3:       atan_step = 20'd20753;
        4:       atan_step = 20'd10417;
        5:       atan_step = 20'd5213;
        6:       atan_step = 20'd2607;
        7:       atan_step = 20'd1304;
        8:       atan_step = 20'd652;
        9:       atan_step = 20'd326;
        10:      atan_step = 20'd163;
        11:      atan_step = 20'd81;
        12:      atan_step = 20'd41;
        13:      atan_step = 20'd20;
        14:      atan_step = 20'd10;
        default: atan_step = 20'd5;
      endcase
    end
  endfunction

  // ==========================================================================
  // Stage registers, index 0 after the pre-rotation
  // ==========================================================================
  reg signed [NVU_CFO_XY_W-1:0] x_q[0:STAGES-1];
  reg signed [NVU_CFO_XY_W-1:0] y_q[0:STAGES-1];
  reg [NVU_CFO_Z_W-1:0] z_q[0:STAGES-1];
  reg [STAGES-1:0] valid_q;
  reg [TAG_W-1:0] tag_q[0:STAGES-1];

  // Valid and tag pipeline
  integer s;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {STAGES{1'b0}};
      for (s = 0; s < STAGES; s = s + 1) tag_q[s] <= {TAG_W{1'b0}};
    end else if (flush) begin
      valid_q <= {STAGES{1'b0}};
    end else begin
      valid_q  <= {valid_q[STAGES-2:0], in_valid};
      tag_q[0] <= in_tag;
      for (s = 1; s < STAGES; s = s + 1) tag_q[s] <= tag_q[s-1];
    end
  end

  // Pre-rotation into the right half plane
  wire signed [NVU_CFO_XY_W-1:0] x_in = {
    {(NVU_CFO_XY_W - NVU_CFO_IN_W) {in_x[NVU_CFO_IN_W-1]}}, in_x
  };
  wire signed [NVU_CFO_XY_W-1:0] y_in = {
    {(NVU_CFO_XY_W - NVU_CFO_IN_W) {in_y[NVU_CFO_IN_W-1]}}, in_y
  };

  always @(posedge clk) begin
    if (x_in[NVU_CFO_XY_W-1]) begin
      x_q[0] <= -x_in;
      y_q[0] <= -y_in;
      z_q[0] <= HALF_TURN;
    end else begin
      x_q[0] <= x_in;
      y_q[0] <= y_in;
      z_q[0] <= {NVU_CFO_Z_W{1'b0}};
    end
  end

  // Micro-rotations
  genvar i;
  generate
    for (i = 0; i < NVU_CFO_ITER; i = i + 1) begin : g_iter
      wire signed [NVU_CFO_XY_W-1:0] x_cur = x_q[i];
      wire signed [NVU_CFO_XY_W-1:0] y_cur = y_q[i];
      wire signed [NVU_CFO_XY_W-1:0] x_shift = x_cur >>> i;
      wire signed [NVU_CFO_XY_W-1:0] y_shift = y_cur >>> i;

      always @(posedge clk) begin
        if (!y_cur[NVU_CFO_XY_W-1]) begin
          x_q[i+1] <= x_cur + y_shift;
          y_q[i+1] <= y_cur - x_shift;
          z_q[i+1] <= z_q[i] + atan_step(i);
        end else begin
          x_q[i+1] <= x_cur - y_shift;
          y_q[i+1] <= y_cur + x_shift;
          z_q[i+1] <= z_q[i] - atan_step(i);
        end
      end
    end
  endgenerate

  // The rotated x is never negative
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NVU_CFO_XY_W-1:0] x_mag = x_q[STAGES-1];
  /* verilator lint_on UNUSEDSIGNAL */

  // Round to 2^16 per turn
  // The low angle bits only carry into the rounded value
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ NVU_CFO_Z_W-1:0] z_round = z_q[STAGES-1] + ROUND_HALF;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_tag   <= {TAG_W{1'b0}};
      out_angle <= {NVU_CFO_ANG_W{1'b0}};
      out_mag   <= {(NVU_CFO_XY_W - 1) {1'b0}};
    end else begin
      out_valid <= valid_q[STAGES-1] & ~flush;
      out_tag   <= tag_q[STAGES-1];
      out_angle <= z_round[NVU_CFO_Z_W-1-:NVU_CFO_ANG_W];
      out_mag   <= x_mag[NVU_CFO_XY_W-2:0];
    end
  end

endmodule
