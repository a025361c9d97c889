// ============================================================================
// nvu_fp_mag.v : pipelined tap magnitude, max plus half min
// ============================================================================
module nvu_fp_mag #(
    parameter integer TAG_W = 1
) (
    clk,
    rst_n,
    flush,
    in_valid,
    in_done,
    in_tag,
    in_i,
    in_q,
    mag_valid,
    mag_done,
    mag_tag,
    mag
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_fp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire in_valid;
  input wire in_done;
  input wire [TAG_W-1:0] in_tag;
  input wire [NVU_CIR_W-1:0] in_i;
  input wire [NVU_CIR_W-1:0] in_q;
  output reg mag_valid;
  output reg mag_done;
  output reg [TAG_W-1:0] mag_tag;
  output reg [NVU_FP_MAG_W-1:0] mag;

  // ==========================================================================
  // Stage 1, absolute values
  // ==========================================================================
  // Held unsigned at the input width, so |-2^23| needs no saturation
  wire [NVU_FP_MAG_W-1:0] abs_i;
  wire [NVU_FP_MAG_W-1:0] abs_q;

  assign abs_i = in_i[NVU_CIR_W-1] ? (~in_i + 1'b1) : in_i;
  assign abs_q = in_q[NVU_CIR_W-1] ? (~in_q + 1'b1) : in_q;

  reg                    abs_valid_q;
  reg                    abs_done_q;
  reg [       TAG_W-1:0] abs_tag_q;
  reg [NVU_FP_MAG_W-1:0] abs_i_q;
  reg [NVU_FP_MAG_W-1:0] abs_q_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abs_valid_q <= 1'b0;
      abs_done_q  <= 1'b0;
      abs_tag_q   <= {TAG_W{1'b0}};
      abs_i_q     <= {NVU_FP_MAG_W{1'b0}};
      abs_q_q     <= {NVU_FP_MAG_W{1'b0}};
    end else begin
      abs_valid_q <= in_valid & ~flush;
      abs_done_q  <= in_done & ~flush;
      abs_tag_q   <= in_tag;
      abs_i_q     <= abs_i;
      abs_q_q     <= abs_q;
    end
  end

  // ==========================================================================
  // Stage 2, larger part and half the smaller
  // ==========================================================================
  reg                    ord_valid_q;
  reg                    ord_done_q;
  reg [       TAG_W-1:0] ord_tag_q;
  reg [NVU_FP_MAG_W-1:0] ord_max_q;
  reg [NVU_FP_MAG_W-2:0] ord_half_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ord_valid_q <= 1'b0;
      ord_done_q  <= 1'b0;
      ord_tag_q   <= {TAG_W{1'b0}};
      ord_max_q   <= {NVU_FP_MAG_W{1'b0}};
      ord_half_q  <= {(NVU_FP_MAG_W - 1) {1'b0}};
    end else begin
      ord_valid_q <= abs_valid_q & ~flush;
      ord_done_q  <= abs_done_q & ~flush;
      ord_tag_q   <= abs_tag_q;
      if (abs_i_q >= abs_q_q) begin
        ord_max_q  <= abs_i_q;
        ord_half_q <= abs_q_q[NVU_FP_MAG_W-1:1];
      end else begin
        ord_max_q  <= abs_q_q;
        ord_half_q <= abs_i_q[NVU_FP_MAG_W-1:1];
      end
    end
  end

  // ==========================================================================
  // Stage 3, magnitude
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mag_valid <= 1'b0;
      mag_done  <= 1'b0;
      mag_tag   <= {TAG_W{1'b0}};
      mag       <= {NVU_FP_MAG_W{1'b0}};
    end else begin
      mag_valid <= ord_valid_q & ~flush;
      mag_done  <= ord_done_q & ~flush;
      mag_tag   <= ord_tag_q;
      mag       <= ord_max_q + {1'b0, ord_half_q};
    end
  end

endmodule
