// ============================================================================
// nvu_seq_ts.v : receive and STS timestamp assembly
// ============================================================================
module nvu_seq_ts (
    clk,
    rst_n,
    ts_take,
    ts_kill,
    ts_rmarker,
    ts_sts_on,
    cfg_cir_peak,
    cfg_rx_ant_dly,
    cfg_sts_margin,
    fp_index,
    fp_sts_index,
    fp_sts_trust,
    cfo_drift_rx,
    cfo_drift_sts,
    cfo_drift_valid,
    ts_rx,
    ts_sts,
    ts_sts_valid,
    ts_attack,
    ts_valid
);

  // Shared constants, most of them used by other units
  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_regs.vh"
  `include "nvu_seq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire ts_take;
  input wire ts_kill;
  input wire [NVU_TIME_W-1:0] ts_rmarker;
  input wire ts_sts_on;
  input wire [NVU_TAP_W-1:0] cfg_cir_peak;
  input wire [NVU_ANT_DLY_W-1:0] cfg_rx_ant_dly;
  input wire [NVU_STS_MARGIN_W-1:0] cfg_sts_margin;
  input wire [NVU_TS_IDX_W-1:0] fp_index;
  input wire [NVU_TS_IDX_W-1:0] fp_sts_index;
  input wire fp_sts_trust;
  input wire [NVU_TS_DRIFT_W-1:0] cfo_drift_rx;
  input wire [NVU_TS_DRIFT_W-1:0] cfo_drift_sts;
  input wire cfo_drift_valid;
  output reg [NVU_TIME_W-1:0] ts_rx;
  output reg [NVU_TIME_W-1:0] ts_sts;
  output reg ts_sts_valid;
  output reg ts_attack;
  output reg ts_valid;

  // ==========================================================================
  // Offset terms at 1/1024 sample
  // ==========================================================================
  localparam integer XSHIFT = NVU_FRAC_W + NVU_TS_XFRAC;

  wire signed [NVU_SEQ_XOFS_W-1:0] peak_ofs;
  wire signed [NVU_SEQ_XOFS_W-1:0] fp_ofs;
  wire signed [NVU_SEQ_XOFS_W-1:0] fp_sts_ofs;
  wire signed [NVU_SEQ_XOFS_W-1:0] drift_rx;
  wire signed [NVU_SEQ_XOFS_W-1:0] drift_sts;
  wire signed [NVU_SEQ_XOFS_W-1:0] ant_dly;

  assign peak_ofs = {{(NVU_SEQ_XOFS_W - NVU_TAP_W - XSHIFT) {1'b0}}, cfg_cir_peak, {XSHIFT{1'b0}}};
  assign fp_ofs = {{(NVU_SEQ_XOFS_W - NVU_TS_IDX_W) {1'b0}}, fp_index};
  assign fp_sts_ofs = {{(NVU_SEQ_XOFS_W - NVU_TS_IDX_W) {1'b0}}, fp_sts_index};
  assign drift_rx = {
    {(NVU_SEQ_XOFS_W - NVU_TS_DRIFT_W) {cfo_drift_rx[NVU_TS_DRIFT_W-1]}}, cfo_drift_rx
  };
  assign drift_sts = {
    {(NVU_SEQ_XOFS_W - NVU_TS_DRIFT_W) {cfo_drift_sts[NVU_TS_DRIFT_W-1]}}, cfo_drift_sts
  };

  // The antenna delay is a whole number of time units, so it can join the sum
  // ahead of the rounding without changing it.
  assign ant_dly = {
    {(NVU_SEQ_XOFS_W - NVU_ANT_DLY_W - NVU_TS_XFRAC) {1'b0}}, cfg_rx_ant_dly, {NVU_TS_XFRAC{1'b0}}
  };

  // ==========================================================================
  // First-path terms, held until the drift terms are valid
  // ==========================================================================
  reg signed [NVU_SEQ_XOFS_W-1:0] rx_fp_q;
  reg signed [NVU_SEQ_XOFS_W-1:0] sts_fp_q;
  reg trust_q;
  reg sts_on_q;
  reg wait_q;

  wire signed [NVU_SEQ_XOFS_W-1:0] rx_fp_now = fp_ofs - peak_ofs - ant_dly;
  wire signed [NVU_SEQ_XOFS_W-1:0] sts_fp_now = fp_sts_ofs - peak_ofs - ant_dly;
  wire signed [NVU_SEQ_XOFS_W-1:0] rx_fp = ts_take ? rx_fp_now : rx_fp_q;
  wire signed [NVU_SEQ_XOFS_W-1:0] sts_fp = ts_take ? sts_fp_now : sts_fp_q;
  wire trust = ts_take ? fp_sts_trust : trust_q;
  wire sts_on = ts_take ? ts_sts_on : sts_on_q;
  wire fire = (ts_take | wait_q) & cfo_drift_valid & ~ts_kill;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_fp_q  <= {NVU_SEQ_XOFS_W{1'b0}};
      sts_fp_q <= {NVU_SEQ_XOFS_W{1'b0}};
      trust_q  <= 1'b0;
      sts_on_q <= 1'b0;
      wait_q   <= 1'b0;
    end else begin
      if (ts_take) begin
        rx_fp_q  <= rx_fp_now;
        sts_fp_q <= sts_fp_now;
        trust_q  <= fp_sts_trust;
        sts_on_q <= ts_sts_on;
      end
      if (ts_kill || fire) wait_q <= 1'b0;
      else if (ts_take) wait_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Stage 1, offset sums
  // ==========================================================================
  reg signed [NVU_SEQ_XOFS_W-1:0] rx_ofs_q;
  reg signed [NVU_SEQ_XOFS_W-1:0] sts_ofs_q;
  reg trust_s1;
  reg sts_on_s1;
  reg sum_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_ofs_q    <= {NVU_SEQ_XOFS_W{1'b0}};
      sts_ofs_q   <= {NVU_SEQ_XOFS_W{1'b0}};
      trust_s1    <= 1'b0;
      sts_on_s1   <= 1'b0;
      sum_valid_q <= 1'b0;
    end else begin
      sum_valid_q <= fire;
      if (fire) begin
        rx_ofs_q  <= rx_fp + drift_rx;
        sts_ofs_q <= sts_fp + drift_sts;
        trust_s1  <= trust;
        sts_on_s1 <= sts_on;
      end
    end
  end

  // ==========================================================================
  // Stage 2, single rounding, times modulo 2^40 and agreement
  // ==========================================================================
  wire signed [NVU_SEQ_XOFS_W-1:0] half = {
    {(NVU_SEQ_XOFS_W - NVU_TS_XFRAC) {1'b0}}, 1'b1, {(NVU_TS_XFRAC - 1) {1'b0}}
  };

  // Bits below the time unit drop out of the rounding
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [NVU_SEQ_XOFS_W-1:0] rx_half = rx_ofs_q + half;
  wire signed [NVU_SEQ_XOFS_W-1:0] sts_half = sts_ofs_q + half;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [NVU_SEQ_ROUND_W-1:0] rx_unit = rx_half[NVU_SEQ_XOFS_W-1:NVU_TS_XFRAC];
  wire signed [NVU_SEQ_ROUND_W-1:0] sts_unit = sts_half[NVU_SEQ_XOFS_W-1:NVU_TS_XFRAC];
  wire [NVU_TIME_W-1:0] rx_unit_ext = {
    {(NVU_TIME_W - NVU_SEQ_ROUND_W) {rx_unit[NVU_SEQ_ROUND_W-1]}}, rx_unit
  };
  wire [NVU_TIME_W-1:0] sts_unit_ext = {
    {(NVU_TIME_W - NVU_SEQ_ROUND_W) {sts_unit[NVU_SEQ_ROUND_W-1]}}, sts_unit
  };

  // Margin in 1/16 sample against a difference in 1/1024 sample
  localparam integer MARGIN_SHIFT = 6;

  wire signed [NVU_SEQ_DIFF_W-1:0] diff = {sts_ofs_q[NVU_SEQ_XOFS_W-1], sts_ofs_q} -
                                          {rx_ofs_q[NVU_SEQ_XOFS_W-1], rx_ofs_q};
  wire [NVU_SEQ_DIFF_W-1:0] diff_abs = diff[NVU_SEQ_DIFF_W-1] ? -diff : diff;
  wire [NVU_SEQ_DIFF_W-1:0] margin = {
    {(NVU_SEQ_DIFF_W - NVU_STS_MARGIN_W - MARGIN_SHIFT) {1'b0}},
    cfg_sts_margin,
    {MARGIN_SHIFT{1'b0}}
  };
  wire agree = sts_on_s1 & trust_s1 & (diff_abs <= margin);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ts_rx        <= {NVU_TIME_W{1'b0}};
      ts_sts       <= {NVU_TIME_W{1'b0}};
      ts_sts_valid <= 1'b0;
      ts_attack    <= 1'b0;
      ts_valid     <= 1'b0;
    end else begin
      ts_valid <= sum_valid_q & ~ts_kill;
      if (sum_valid_q && !ts_kill) begin
        ts_rx        <= ts_rmarker + rx_unit_ext;
        ts_sts       <= ts_rmarker + sts_unit_ext;
        ts_sts_valid <= agree;
        ts_attack    <= sts_on_s1 & ~agree;
      end
    end
  end

endmodule
