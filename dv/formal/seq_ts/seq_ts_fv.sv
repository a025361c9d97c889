// ============================================================================
// seq_ts_fv.sv : timestamp assembly against its formula, formal wrapper
// ============================================================================
module seq_ts_fv (
    input wire        clk,
    input wire        rst_n,
    input wire        ts_take,
    input wire        ts_kill,
    input wire [39:0] ts_rmarker,
    input wire        ts_sts_on,
    input wire [ 8:0] cfg_cir_peak,
    input wire [15:0] cfg_rx_ant_dly,
    input wire [ 7:0] cfg_sts_margin,
    input wire [18:0] fp_index,
    input wire [18:0] fp_sts_index,
    input wire        fp_sts_trust,
    input wire [18:0] cfo_drift_rx,
    input wire [18:0] cfo_drift_sts,
    input wire        cfo_drift_valid
);

  wire [39:0] ts_rx;
  wire [39:0] ts_sts;
  wire        ts_sts_valid;
  wire        ts_attack;
  wire        ts_valid;

  nvu_seq_ts u_ts (
      .clk            (clk),
      .rst_n          (rst_n),
      .ts_take        (ts_take),
      .ts_kill        (ts_kill),
      .ts_rmarker     (ts_rmarker),
      .ts_sts_on      (ts_sts_on),
      .cfg_cir_peak   (cfg_cir_peak),
      .cfg_rx_ant_dly (cfg_rx_ant_dly),
      .cfg_sts_margin (cfg_sts_margin),
      .fp_index       (fp_index),
      .fp_sts_index   (fp_sts_index),
      .fp_sts_trust   (fp_sts_trust),
      .cfo_drift_rx   (cfo_drift_rx),
      .cfo_drift_sts  (cfo_drift_sts),
      .cfo_drift_valid(cfo_drift_valid),
      .ts_rx          (ts_rx),
      .ts_sts         (ts_sts),
      .ts_sts_valid   (ts_sts_valid),
      .ts_attack      (ts_attack),
      .ts_valid       (ts_valid)
  );

  // ==========================================================================
  // Start from reset, active set and RMARKER held for the frame
  // ==========================================================================
  reg started_q = 1'b0;

  always @(posedge clk) begin
    started_q <= 1'b1;
    if (!started_q) assume (!rst_n);
    if (started_q) begin
      assume (rst_n);
      assume ($stable(ts_rmarker) && $stable(cfg_cir_peak) && $stable(cfg_rx_ant_dly));
      assume ($stable(cfg_sts_margin));
    end
  end

  // ==========================================================================
  // Reference, 64-bit signed at 1/1024 sample
  // ==========================================================================
  reg signed [23:0] rx_ref_q;
  reg signed [23:0] sts_ref_q;
  reg               trust_q;
  reg               sts_on_q;
  reg               wait_q;
  reg               done_q;
  reg signed [23:0] rx_sum_q;
  reg signed [23:0] sts_sum_q;

  wire signed [23:0] peak_ref = $signed({5'd0, cfg_cir_peak, 10'd0});
  wire signed [23:0] ant_ref = $signed({5'd0, cfg_rx_ant_dly, 3'd0});
  wire signed [23:0] rx_now = $signed({5'd0, fp_index}) - peak_ref - ant_ref;
  wire signed [23:0] sts_now = $signed({5'd0, fp_sts_index}) - peak_ref - ant_ref;
  wire fire = (ts_take || wait_q) && cfo_drift_valid && !ts_kill;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_ref_q  <= 24'sd0;
      sts_ref_q <= 24'sd0;
      trust_q   <= 1'b0;
      sts_on_q  <= 1'b0;
      wait_q    <= 1'b0;
      done_q    <= 1'b0;
      rx_sum_q  <= 24'sd0;
      sts_sum_q <= 24'sd0;
    end else begin
      done_q <= fire;
      if (fire) begin
        rx_sum_q  <= (ts_take ? rx_now : rx_ref_q) + $signed({{5{cfo_drift_rx[18]}}, cfo_drift_rx});
        sts_sum_q <= (ts_take ? sts_now : sts_ref_q) +
            $signed({{5{cfo_drift_sts[18]}}, cfo_drift_sts});
        trust_q   <= ts_take ? fp_sts_trust : trust_q;
        sts_on_q  <= ts_take ? ts_sts_on : sts_on_q;
      end else if (ts_take) begin
        rx_ref_q  <= rx_now;
        sts_ref_q <= sts_now;
        trust_q   <= fp_sts_trust;
        sts_on_q  <= ts_sts_on;
      end
      if (ts_kill || fire) wait_q <= 1'b0;
      else if (ts_take) wait_q <= 1'b1;
    end
  end

  // The antenna delay is whole time units, so subtracting it at 1/1024 sample ahead of the
  // rounding gives the same result as subtracting it after. The sums stay within 22 bits.
  wire signed [23:0] rx_half = rx_sum_q + 24'sd4;
  wire signed [23:0] sts_half = sts_sum_q + 24'sd4;
  wire [39:0] rx_unit = {{19{rx_half[23]}}, rx_half[23:3]};
  wire [39:0] sts_unit = {{19{sts_half[23]}}, sts_half[23:3]};
  wire [39:0] rx_expect = ts_rmarker + rx_unit;
  wire [39:0] sts_expect = ts_rmarker + sts_unit;
  wire signed [23:0] diff = sts_sum_q - rx_sum_q;
  wire [23:0] diff_abs = diff[23] ? -diff : diff;
  wire agree = sts_on_q && trust_q && diff_abs <= {10'd0, cfg_sts_margin, 6'd0};

  reg        check_q;
  reg [39:0] rx_expect_q;
  reg [39:0] sts_expect_q;
  reg        agree_q;
  reg        sts_on_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_q      <= 1'b0;
      rx_expect_q  <= 40'd0;
      sts_expect_q <= 40'd0;
      agree_q      <= 1'b0;
      sts_on_s2    <= 1'b0;
    end else begin
      check_q      <= done_q && !ts_kill;
      rx_expect_q  <= rx_expect;
      sts_expect_q <= sts_expect;
      agree_q      <= agree;
      sts_on_s2    <= sts_on_q;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always @(posedge clk) begin
    if (started_q && rst_n) begin
      assert (ts_valid == check_q);
      if (ts_valid) begin
        assert (ts_rx == rx_expect_q);
        assert (ts_sts == sts_expect_q);
        assert (ts_sts_valid == agree_q);
        assert (ts_attack == (sts_on_s2 && !agree_q));
      end
      cover (ts_valid && ts_sts_valid && rx_expect_q[2:0] != 3'd0);
      cover (ts_valid && ts_attack && ts_sts_on);
    end
  end

endmodule
