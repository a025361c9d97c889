// ============================================================================
// nvu_tx_rs.v : systematic RS(63,55) parity encoder
// ============================================================================
module nvu_tx_rs (
    clk,
    rst_n,
    rs_clear,
    rs_data_valid,
    rs_data,
    rs_par_shift,
    rs_parity
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_code_defs.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "nvu_gf_func.vh"

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;
  input wire rs_clear;
  input wire rs_data_valid;
  input wire [NVU_GF_W-1:0] rs_data;
  input wire rs_par_shift;
  output wire [NVU_GF_W-1:0] rs_parity;

  // ==========================================================================
  // Parity register, coefficient of x^k in slot k
  // ==========================================================================
  // Shifting out all eight parity symbols leaves the register at zero, so a block
  // needs no clear before the next one.
  reg [NVU_RS_PAR*NVU_GF_W-1:0] par_q;
  reg [NVU_RS_PAR*NVU_GF_W-1:0] par_feed;
  reg [NVU_RS_PAR*NVU_GF_W-1:0] par_shift;
  wire [NVU_GF_W-1:0] feedback;
  integer k;

  assign feedback = rs_data ^ par_q[(NVU_RS_PAR-1)*NVU_GF_W+:NVU_GF_W];

  always @(*) begin
    par_shift = {par_q[(NVU_RS_PAR-1)*NVU_GF_W-1:0], {NVU_GF_W{1'b0}}};
    par_feed  = par_shift;
    for (k = 0; k < NVU_RS_PAR; k = k + 1) begin
      par_feed[k*NVU_GF_W+:NVU_GF_W] = par_shift[k*NVU_GF_W+:NVU_GF_W] ^
          gf_mul(feedback, NVU_RS_GEN[k*NVU_GF_W+:NVU_GF_W]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      par_q <= {(NVU_RS_PAR * NVU_GF_W) {1'b0}};
    end else if (rs_clear) begin
      par_q <= {(NVU_RS_PAR * NVU_GF_W) {1'b0}};
    end else if (rs_data_valid) begin
      par_q <= par_feed;
    end else if (rs_par_shift) begin
      par_q <= par_shift;
    end
  end

  assign rs_parity = par_q[(NVU_RS_PAR-1)*NVU_GF_W+:NVU_GF_W];

endmodule
