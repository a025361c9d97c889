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
    cfo_res_rmarker,
    cfo_res_mean,
    cfo_res_sts,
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
  input wire [15:0] cfo_res_rmarker;
  input wire [15:0] cfo_res_mean;
  input wire [15:0] cfo_res_sts;
  output reg [NVU_TIME_W-1:0] ts_rx;
  output reg [NVU_TIME_W-1:0] ts_sts;
  output reg ts_valid;

  // ==========================================================================
  // Offset terms
  // ==========================================================================
  wire signed [NVU_SEQ_OFS_W-1:0] peak_ofs;
  wire signed [NVU_SEQ_OFS_W-1:0] fp_ofs;
  wire signed [NVU_SEQ_OFS_W-1:0] fp_sts_ofs;
  wire signed [NVU_SEQ_OFS_W-1:0] res_marker;
  wire signed [NVU_SEQ_OFS_W-1:0] res_mean;
  wire signed [NVU_SEQ_OFS_W-1:0] res_sts;
  wire signed [NVU_SEQ_OFS_W-1:0] ant_dly;

  assign peak_ofs = {
    {(NVU_SEQ_OFS_W - NVU_TAP_W - NVU_FRAC_W) {1'b0}}, cfg_cir_peak, {NVU_FRAC_W{1'b0}}
  };
  assign fp_ofs = {{(NVU_SEQ_OFS_W - 16) {1'b0}}, fp_index};
  assign fp_sts_ofs = {{(NVU_SEQ_OFS_W - 16) {1'b0}}, fp_sts_index};
  assign res_marker = {{(NVU_SEQ_OFS_W - 16) {cfo_res_rmarker[15]}}, cfo_res_rmarker};
  assign res_mean = {{(NVU_SEQ_OFS_W - 16) {cfo_res_mean[15]}}, cfo_res_mean};
  assign res_sts = {{(NVU_SEQ_OFS_W - 16) {cfo_res_sts[15]}}, cfo_res_sts};
  assign ant_dly = {{(NVU_SEQ_OFS_W - NVU_ANT_DLY_W) {1'b0}}, cfg_rx_ant_dly};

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
      sum_valid_q <= ts_take & ~ts_kill;
      if (ts_take) begin
        rx_ofs_q  <= fp_ofs - peak_ofs + res_marker - res_mean - ant_dly;
        sts_ofs_q <= fp_sts_ofs - peak_ofs + res_marker - res_sts - ant_dly;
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
