// ============================================================================
// nvu_sfd_lead.v : drift lead of the first tracking window
// ============================================================================
module nvu_sfd_lead (
    clk,
    rst_n,
    cfg_prf,
    cfg_code_len,
    cfg_acq_m,
    cfo_rate,
    lead
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_cfo_defs.vh"
  `include "nvu_sfd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SPAN_W = NVU_SFD_SPAN_W;
  localparam integer RATE_W = NVU_CFO_RATE_W - NVU_SFD_LEAD_CUT;
  localparam integer PROD_W = RATE_W + SPAN_W + 1;
  localparam integer LEAD_W = NVU_SFD_TAP_AW + 1;
  localparam [SPAN_W-1:0] SPAN_SYMS = NVU_SFD_LEAD_SYMS[SPAN_W-1:0];
  localparam [SPAN_W-1:0] SPAN_FIX = NVU_SFD_LEAD_FIX[SPAN_W-1:0];
  localparam signed [PROD_W-1:0] HALF = 1 <<< (NVU_SFD_LEAD_SHIFT - 1);
  localparam signed [PROD_W-1:0] LEAD_HI = {{(PROD_W - 32) {1'b0}}, NVU_SFD_LEAD_MAX};
  localparam signed [PROD_W-1:0] LEAD_LO = -LEAD_HI;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;
  input wire cfg_prf;
  input wire cfg_code_len;
  input wire [NVU_M_W-1:0] cfg_acq_m;
  input wire [NVU_CFO_RATE_W-1:0] cfo_rate;
  output reg signed [LEAD_W-1:0] lead;

  // ==========================================================================
  // Span in 1/16 cycle
  // ==========================================================================
  wire [NVU_SFD_N_W-1:0] sym_len = cfg_prf ?
      (cfg_code_len ? NVU_SFD_N_L2_LONG : NVU_SFD_N_L2_SHORT) :
      (cfg_code_len ? NVU_SFD_N_L4_LONG : NVU_SFD_N_L4_SHORT);

  reg [SPAN_W-1:0] span_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      span_q <= {SPAN_W{1'b0}};
    end else begin
      span_q <= ({{(SPAN_W - NVU_M_W) {1'b0}}, cfg_acq_m} + SPAN_SYMS) *
                {{(SPAN_W - NVU_SFD_N_W) {1'b0}}, sym_len} + SPAN_FIX;
    end
  end

  // ==========================================================================
  // Drift over the span, rounded to whole samples
  // ==========================================================================
  // The low rate bits only carry below a hundredth of a sample
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [NVU_CFO_RATE_W-1:0] rate_full = cfo_rate;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [RATE_W-1:0] rate_cut = rate_full[NVU_CFO_RATE_W-1:NVU_SFD_LEAD_CUT];

  reg signed [PROD_W-1:0] prod_q;

  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PROD_W-1:0] whole = (prod_q + HALF) >>> NVU_SFD_LEAD_SHIFT;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prod_q <= {PROD_W{1'b0}};
      lead   <= {LEAD_W{1'b0}};
    end else begin
      prod_q <= rate_cut * $signed({1'b0, span_q});
      if (whole > LEAD_HI) begin
        lead <= LEAD_HI[LEAD_W-1:0];
      end else if (whole < LEAD_LO) begin
        lead <= LEAD_LO[LEAD_W-1:0];
      end else begin
        lead <= whole[LEAD_W-1:0];
      end
    end
  end

endmodule
