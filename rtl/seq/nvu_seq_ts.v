// ============================================================================
// nvu_seq_ts.v : receive and STS timestamp assembly
// ============================================================================
module nvu_seq_ts (
    clk,
    rst_n,
    ts_take,
    ts_kill,
    ts_rmarker,
    cfg_cir_peak,
    cfg_rx_ant_dly,
    fp_index,
    fp_sts_index,
    cfo_drift_rx,
    cfo_drift_sts,
    cfo_drift_valid,
    ts_rx,
    ts_sts,
    ts_valid
);

  // Shared constants, most of them used by other units
  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_seq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire ts_take;
  input wire ts_kill;
  input wire [NVU_TIME_W-1:0] ts_rmarker;
  input wire [NVU_TAP_W-1:0] cfg_cir_peak;
  input wire [NVU_ANT_DLY_W-1:0] cfg_rx_ant_dly;
  input wire [15:0] fp_index;
  input wire [15:0] fp_sts_index;
  input wire [15:0] cfo_drift_rx;
  input wire [15:0] cfo_drift_sts;
  input wire cfo_drift_valid;
  output reg [NVU_TIME_W-1:0] ts_rx;
  output reg [NVU_TIME_W-1:0] ts_sts;
  output reg ts_valid;

  // ==========================================================================
  // Offset terms
  // ==========================================================================
  wire signed [NVU_SEQ_OFS_W-1:0] peak_ofs;
  wire signed [NVU_SEQ_OFS_W-1:0] fp_ofs;
  wire signed [NVU_SEQ_OFS_W-1:0] fp_sts_ofs;
  wire signed [NVU_SEQ_OFS_W-1:0] drift_rx;
  wire signed [NVU_SEQ_OFS_W-1:0] drift_sts;
  wire signed [NVU_SEQ_OFS_W-1:0] ant_dly;

  assign peak_ofs = {
    {(NVU_SEQ_OFS_W - NVU_TAP_W - NVU_FRAC_W) {1'b0}}, cfg_cir_peak, {NVU_FRAC_W{1'b0}}
  };
  assign fp_ofs = {{(NVU_SEQ_OFS_W - 16) {1'b0}}, fp_index};
  assign fp_sts_ofs = {{(NVU_SEQ_OFS_W - 16) {1'b0}}, fp_sts_index};
  assign drift_rx = {{(NVU_SEQ_OFS_W - 16) {cfo_drift_rx[15]}}, cfo_drift_rx};
  assign drift_sts = {{(NVU_SEQ_OFS_W - 16) {cfo_drift_sts[15]}}, cfo_drift_sts};
  assign ant_dly = {{(NVU_SEQ_OFS_W - NVU_ANT_DLY_W) {1'b0}}, cfg_rx_ant_dly};

  // ==========================================================================
  // First-path terms, held until the drift terms are valid
  // ==========================================================================
  reg signed [NVU_SEQ_OFS_W-1:0] rx_fp_q;
  reg signed [NVU_SEQ_OFS_W-1:0] sts_fp_q;
  reg wait_q;

  wire signed [NVU_SEQ_OFS_W-1:0] rx_fp_now = fp_ofs - peak_ofs - ant_dly;
  wire signed [NVU_SEQ_OFS_W-1:0] sts_fp_now = fp_sts_ofs - peak_ofs - ant_dly;
  wire signed [NVU_SEQ_OFS_W-1:0] rx_fp = ts_take ? rx_fp_now : rx_fp_q;
  wire signed [NVU_SEQ_OFS_W-1:0] sts_fp = ts_take ? sts_fp_now : sts_fp_q;
  wire fire = (ts_take | wait_q) & cfo_drift_valid & ~ts_kill;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_fp_q  <= {NVU_SEQ_OFS_W{1'b0}};
      sts_fp_q <= {NVU_SEQ_OFS_W{1'b0}};
      wait_q   <= 1'b0;
    end else begin
      if (ts_take) begin
        rx_fp_q  <= rx_fp_now;
        sts_fp_q <= sts_fp_now;
      end
      if (ts_kill || fire) wait_q <= 1'b0;
      else if (ts_take) wait_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Stage 1, offset sums
  // ==========================================================================
  reg signed [NVU_SEQ_OFS_W-1:0] rx_ofs_q;
  reg signed [NVU_SEQ_OFS_W-1:0] sts_ofs_q;
  reg sum_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_ofs_q    <= {NVU_SEQ_OFS_W{1'b0}};
      sts_ofs_q   <= {NVU_SEQ_OFS_W{1'b0}};
      sum_valid_q <= 1'b0;
    end else begin
      sum_valid_q <= fire;
      if (fire) begin
        rx_ofs_q  <= rx_fp + drift_rx;
        sts_ofs_q <= sts_fp + drift_sts;
      end
    end
  end

  // ==========================================================================
  // Stage 2, times modulo 2^40
  // ==========================================================================
  wire [NVU_TIME_W-1:0] rx_ofs_ext;
  wire [NVU_TIME_W-1:0] sts_ofs_ext;

  assign rx_ofs_ext  = {{(NVU_TIME_W - NVU_SEQ_OFS_W) {rx_ofs_q[NVU_SEQ_OFS_W-1]}}, rx_ofs_q};
  assign sts_ofs_ext = {{(NVU_TIME_W - NVU_SEQ_OFS_W) {sts_ofs_q[NVU_SEQ_OFS_W-1]}}, sts_ofs_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ts_rx    <= {NVU_TIME_W{1'b0}};
      ts_sts   <= {NVU_TIME_W{1'b0}};
      ts_valid <= 1'b0;
    end else begin
      ts_valid <= sum_valid_q & ~ts_kill;
      if (sum_valid_q) begin
        ts_rx  <= ts_rmarker + rx_ofs_ext;
        ts_sts <= ts_rmarker + sts_ofs_ext;
      end
    end
  end

endmodule
