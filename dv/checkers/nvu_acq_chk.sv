// ============================================================================
// nvu_acq_chk.sv : acquisition assertions
// ============================================================================
module nvu_acq_chk (
    input wire        clk,
    input wire        rst_n,
    input wire [ 3:0] seq_phase,
    input wire        cfg_chain,
    input wire        cfg_prf,
    input wire        cfg_code_len,
    input wire [ 4:0] cfg_acq_m,
    input wire        rfe_gain_step_0,
    input wire        rfe_gain_step_1,
    input wire        acq_detect,
    input wire        acq_corr_valid,
    input wire [29:0] acq_corr_cyc
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Samples of one round, M x Lc x L
  wire [15:0] code_len = cfg_code_len ? 16'd127 : 16'd31;
  wire [15:0] spread = cfg_prf ? 16'd2 : 16'd4;
  wire [15:0] round_samples = cfg_acq_m * code_len * spread;
  wire step = cfg_chain ? rfe_gain_step_1 : rfe_gain_step_0;
  reg [15:0] quiet;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet <= 16'd0;
    end else if (step) begin
      quiet <= round_samples;
    end else if (quiet > 16'd8) begin
      quiet <= quiet - 16'd8;
    end else begin
      quiet <= 16'd0;
    end
  end

  reg past_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid <= 1'b0;
    end else begin
      past_valid <= 1'b1;
    end
  end

  // Detection only while hunting
  property p_detect_hunt;
    @(posedge clk) disable iff (!rst_n || !past_valid) acq_detect |-> ($past(
        seq_phase
    ) == NVU_PH_RX_HUNT);
  endproperty
  a_detect_hunt :
  assert property (p_detect_hunt)
  else $error("acq: detection outside RX_HUNT");

  // No detection within one round after a gain step
  property p_detect_quiet;
    @(posedge clk) disable iff (!rst_n) acq_detect |-> (quiet == 16'd0) && !step;
  endproperty
  a_detect_quiet :
  assert property (p_detect_quiet)
  else $error("acq: detection within one round of a gain step");

  // The correlator stream advances one cycle tag per cycle
  property p_corr_tag;
    @(posedge clk) disable iff (!rst_n || !past_valid) (acq_corr_valid && $past(
        acq_corr_valid
    )) |-> (acq_corr_cyc == $past(
        acq_corr_cyc
    ) + 30'd1);
  endproperty
  a_corr_tag :
  assert property (p_corr_tag)
  else $error("acq: correlator cycle tag skipped");

endmodule

bind nvu_acq nvu_acq_chk u_acq_chk (.*);
