// ============================================================================
// nvu_cfo_tb.sv : unit bench for nvu_cfo open-loop frames
// ============================================================================

`timescale 1ns / 1ps

module nvu_cfo_tb;

  `include "nvu_params.vh"

  localparam real    CLK_NS      = 16.0256;
  localparam integer CFO_HOLD    = 24;
  localparam longint SCALE_DFLT  = 19231;
  localparam longint DRIFT_K     = 17180;
  localparam longint SAMPLE      = 64'sd1 << 27;
  localparam longint HALF        = 64'sd1 << 26;
  localparam longint MEAN_TOL    = 64'sd1 << 21;
  localparam integer DETECT_GAP  = 12;
  localparam integer CAPTURE_LAG = 120;
  localparam integer CNT_MAX     = 32767;
  localparam integer CNT_MIN     = -32768;
  localparam integer SAT_EXTRA   = 16;
  localparam integer HOLD_CYC    = 100;
  localparam integer ACC_CYC     = 1500;
  localparam integer MEAN_WAIT   = 40;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  logic                   clk = 1'b0;
  logic                   rst_n = 1'b1;

  logic [NVU_PHASE_W-1:0] seq_phase = NVU_PH_IDLE;
  logic                   seq_abort = 1'b0;
  logic                   seq_rx_start = 1'b0;
  logic                   seq_frame_end = 1'b0;
  logic                   cfg_prf = 1'b0;
  logic                   cfg_code_len = 1'b1;
  logic                   cfg_payload = 1'b0;
  logic [1:0]             cfg_sts_segs = 2'd0;
  logic [NVU_NCO_W-1:0]   cfg_nco_init = '0;
  logic [31:0]            cfg_cfo = '0;
  logic                   acq_detect = 1'b0;
  logic [NVU_CYC_W-1:0]   rfe_dly_cyc = '0;
  logic                   sfd_acc_start = 1'b0;
  logic [NVU_SMPT_W-1:0]  sfd_acc_time = '0;
  logic                   sfd_acc_on = 1'b0;
  logic                   sfd_confirm = 1'b0;
  logic                   sfd_proj_valid = 1'b0;
  logic [23:0]            sfd_proj_i = '0;
  logic [23:0]            sfd_proj_q = '0;
  logic                   sfd_proj_tpl = 1'b0;
  logic                   sfd_commit = 1'b0;
  logic [NVU_TIME_W-1:0]  sfd_rmarker = '0;
  logic                   sts_part_valid = 1'b0;
  logic [47:0]            sts_part_i = '0;
  logic [47:0]            sts_part_q = '0;

  logic [NVU_NCO_W-1:0]   cfo_nco_word;
  logic                   cfo_nco_load;
  logic                   cfo_coarse_done;
  logic                   cfo_slip;
  logic                   cfo_slip_dir;
  logic [NVU_LANE_W-1:0]  cfo_slip_lane;
  logic [15:0]            cfo_slip_cnt;
  logic                   cfo_tpl_renew;
  logic [31:0]            cfo_ppm;
  logic [NVU_NCO_W-1:0]   cfo_nco_end;
  logic [15:0]            cfo_res_rmarker;
  logic [15:0]            cfo_res_mean;
  logic [7:0]             cfo_res_span;
  logic [15:0]            cfo_res_sts;
  logic                   cfo_res_valid;

  always #(CLK_NS / 2.0) clk = ~clk;
  initial #1 rst_n = 1'b0;

  // Projections reach the unit only in the fit test, so W stays on NCO_INIT elsewhere
  nvu_cfo dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .seq_phase      (seq_phase),
      .seq_abort      (seq_abort),
      .seq_rx_start   (seq_rx_start),
      .seq_frame_end  (seq_frame_end),
      .cfg_prf        (cfg_prf),
      .cfg_code_len   (cfg_code_len),
      .cfg_payload    (cfg_payload),
      .cfg_sts_segs   (cfg_sts_segs),
      .cfg_nco_init   (cfg_nco_init),
      .cfg_cfo        (cfg_cfo),
      .acq_detect     (acq_detect),
      .rfe_dly_cyc    (rfe_dly_cyc),
      .sfd_proj_valid (sfd_proj_valid),
      .sfd_proj_i     (sfd_proj_i),
      .sfd_proj_q     (sfd_proj_q),
      .sfd_proj_tpl   (sfd_proj_tpl),
      .sfd_acc_start  (sfd_acc_start),
      .sfd_acc_time   (sfd_acc_time),
      .sfd_acc_on     (sfd_acc_on),
      .sfd_commit     (sfd_commit),
      .sfd_confirm    (sfd_confirm),
      .sfd_cancel     (1'b0),
      .sfd_rmarker    (sfd_rmarker),
      .sts_part_valid (sts_part_valid),
      .sts_part_i     (sts_part_i),
      .sts_part_q     (sts_part_q),
      .dem_phase_valid(1'b0),
      .dem_phase_err  (16'd0),
      .cfo_nco_word   (cfo_nco_word),
      .cfo_nco_load   (cfo_nco_load),
      .cfo_coarse_done(cfo_coarse_done),
      .cfo_slip       (cfo_slip),
      .cfo_slip_dir   (cfo_slip_dir),
      .cfo_slip_lane  (cfo_slip_lane),
      .cfo_slip_cnt   (cfo_slip_cnt),
      .cfo_tpl_renew  (cfo_tpl_renew),
      .cfo_ppm        (cfo_ppm),
      .cfo_nco_end    (cfo_nco_end),
      .cfo_res_rmarker(cfo_res_rmarker),
      .cfo_res_mean   (cfo_res_mean),
      .cfo_res_span   (cfo_res_span),
      .cfo_res_sts    (cfo_res_sts),
      .cfo_res_valid  (cfo_res_valid)
  );

  // ==========================================================================
  // Run context
  // ==========================================================================
  string  test_name;
  string  seed_name;
  int     failures = 0;
  longint cycle = 0;
  longint watchdog = 10_000_000;
  longint nco_now = 0;

  function automatic void fail(string what, string expected, string seen);
    failures++;
    if (failures <= 20)
      $display("TEST FAILED: %s: %s, NCO_INIT %0d, seed %s, cycle %0d, expected %s, seen %s",
               test_name, what, nco_now, seed_name, cycle, expected, seen);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    rfe_dly_cyc <= rfe_dly_cyc + 1'b1;
    if (cycle > watchdog) begin
      $display("TEST FAILED: %s: watchdog, seed %s, cycle %0d", test_name, seed_name, cycle);
      $fatal(1, "watchdog");
    end
  end

  // ==========================================================================
  // Offset model
  // ==========================================================================
  function automatic longint ppm_of(longint word);
    longint product;
    product = (word * SCALE_DFLT) >>> 6;
    if (product > 64'sh7FFF_FFFF) product = 64'sh7FFF_FFFF;
    if (product < -64'sh8000_0000) product = -64'sh8000_0000;
    return product;
  endfunction

  function automatic longint rate_of(longint word);
    return -((ppm_of(word) * DRIFT_K) >>> 20);
  endfunction

  // ==========================================================================
  // Slip monitor
  // ==========================================================================
  // The count is compared in every cycle of an open frame. It moves in the cycle of its slip.
  bit     watching = 1'b0;
  bit     expect_skip = 1'b0;
  longint gap_min = 0;
  longint gap_max = 0;
  longint last_slip = -1;
  longint slips_seen = 0;
  int     model_count = 0;

  // Half-sample rule around the mean residual once the mean is formed
  bit     data_payload = 1'b0;
  bit     data_mode = 1'b0;
  bit     data_first = 1'b0;
  longint data_ref = 0;
  longint data_since = 0;
  longint detect_cycle = 0;
  longint frame_rate = 0;
  longint residual_log[$];
  longint acc_sum = 0;
  longint acc_count = 0;

  function automatic longint magnitude(longint value);
    return value < 0 ? -value : value;
  endfunction

  // R before this cycle's slip, within one cycle of drift
  function automatic longint residual_now();
    return (cycle - detect_cycle) * frame_rate - SAMPLE * model_count;
  endfunction

  function automatic void check_data_rule();
    longint lead;
    longint slack;
    lead  = residual_now() - data_ref;
    slack = 2 * magnitude(frame_rate) + MEAN_TOL;
    if (cfo_slip) begin
      if (magnitude(lead) < HALF - slack)
        fail("data slip before half a sample", $sformatf("|R - C| >= %0d", HALF - slack),
             $sformatf("%0d", lead));
      if ((lead < 0) != cfo_slip_dir)
        fail("data slip direction", lead < 0 ? "SKIP" : "REPEAT", cfo_slip_dir ? "SKIP" : "REPEAT");
    end else if (cycle - data_since > NVU_SLIP_MIN_CYC && magnitude(lead) > HALF + slack) begin
      fail("residual within half a sample of the mean", $sformatf("|R - C| <= %0d", HALF + slack),
           $sformatf("%0d", lead));
    end
  endfunction

  // The CIR takes the delayed residual, 97 cycles old when sfd_acc_on names its cycle
  always @(posedge clk) begin
    if (watching) begin
      residual_log.push_back(residual_now());
      if (sfd_acc_on && residual_log.size() > 97) begin
        acc_sum += residual_log[residual_log.size()-98];
        acc_count++;
      end
      if (data_payload && cfo_res_valid && !data_mode) begin
        data_mode  = 1'b1;
        data_first = 1'b1;
        data_ref   = acc_sum / acc_count;
        data_since = cycle;
        if (magnitude((longint'($signed(cfo_res_mean)) <<< 20) - data_ref) > MEAN_TOL)
          fail("mean residual", $sformatf("%0.2f", real'(data_ref) / 1048576.0),
               $sformatf("%0d", $signed(cfo_res_mean)));
      end
      if (data_mode) check_data_rule();

      // The first data slip breaks the whole-sample interval
      if (cfo_slip) begin
        if (!data_mode && cfo_slip_dir != expect_skip)
          fail("slip direction", expect_skip ? "SKIP" : "REPEAT", cfo_slip_dir ? "SKIP" : "REPEAT");
        if (last_slip >= 0 && !data_first &&
            (cycle - last_slip < gap_min || cycle - last_slip > gap_max))
          fail("slip interval", $sformatf("%0d to %0d", gap_min, gap_max),
               $sformatf("%0d", cycle - last_slip));
        if (data_mode) data_first = 1'b0;
        last_slip = cycle;
        slips_seen++;
        if (cfo_slip_dir && model_count > CNT_MIN) model_count--;
        if (!cfo_slip_dir && model_count < CNT_MAX) model_count++;
      end
      if ($signed(cfo_slip_cnt) != model_count)
        fail("slip count", $sformatf("%0d", model_count), $sformatf("%0d", $signed(cfo_slip_cnt)));
    end
  end

  // ==========================================================================
  // Frame steps
  // ==========================================================================
  task automatic open_frame(longint word);
    longint rate;
    nco_now = word;
    cfg_nco_init <= word[NVU_NCO_W-1:0];
    cfg_cfo <= 32'd1 << CFO_HOLD;
    seq_phase <= NVU_PH_RX_WAIT;
    @(posedge clk);
    seq_rx_start <= 1'b1;
    @(posedge clk);
    seq_rx_start <= 1'b0;
    seq_phase <= NVU_PH_RX_HUNT;
    repeat (DETECT_GAP) @(posedge clk);

    // Detection, then the accumulation start as soon as the coarse step is done
    acq_detect <= 1'b1;
    @(posedge clk);
    acq_detect <= 1'b0;
    seq_phase <= NVU_PH_RX_TRACK;
    detect_cycle = cycle;
    rate = rate_of(word);
    frame_rate = rate;
    expect_skip = rate < 0;
    gap_min = (rate == 0) ? 0 : SAMPLE / (rate < 0 ? -rate : rate);
    gap_max = (rate == 0) ? 0 : gap_min + 1;
    last_slip = -1;
    slips_seen = 0;
    model_count = 0;
    @(posedge clk);
    #1;
    watching = 1'b1;
    if (cfo_coarse_done !== 1'b1) fail("coarse done with HOLD", "1", $sformatf("%b", cfo_coarse_done));
    sfd_acc_start <= 1'b1;
    sfd_acc_time <= {rfe_dly_cyc + NVU_CYC_W'(CAPTURE_LAG), 3'b000};
    @(posedge clk);
    sfd_acc_start <= 1'b0;
  endtask

  task automatic close_frame();
    longint expected_ppm;
    seq_phase <= NVU_PH_RX_END;
    @(posedge clk);
    seq_phase <= NVU_PH_IDLE;
    seq_frame_end <= 1'b1;
    @(posedge clk);
    seq_frame_end <= 1'b0;
    @(posedge clk);
    #1;
    expected_ppm = ppm_of(nco_now);
    if ($signed(cfo_ppm) != expected_ppm)
      fail("CFO_PPM of an open-loop frame", $sformatf("%0d", expected_ppm),
           $sformatf("%0d", $signed(cfo_ppm)));
    if (cfo_nco_end != nco_now[NVU_NCO_W-1:0])
      fail("NCO word at frame end", $sformatf("%0d", nco_now[NVU_NCO_W-1:0]),
           $sformatf("%0d", cfo_nco_end));
    $display("frame NCO_INIT %0d: %0d slips, count %0d, ppm %0d", nco_now, slips_seen,
             $signed(cfo_slip_cnt), $signed(cfo_ppm));
    repeat (HOLD_CYC) begin
      if ($signed(cfo_slip_cnt) != model_count)
        fail("slip count after the frame", $sformatf("%0d", model_count),
             $sformatf("%0d", $signed(cfo_slip_cnt)));
      if (cfo_slip) fail("slip from an idle unit", "none", "slip");
      @(posedge clk);
      #1;
    end
    watching = 1'b0;
    data_mode = 1'b0;
    data_first = 1'b0;
    residual_log.delete();
    acc_sum = 0;
    acc_count = 0;
  endtask

  // CIR accumulation from the reference capture on, then the confirm and the mean
  task automatic accumulate_confirm();
    repeat (CAPTURE_LAG + 2) @(posedge clk);
    sfd_acc_on <= 1'b1;
    repeat (ACC_CYC) @(posedge clk);
    sfd_acc_on <= 1'b0;
    @(posedge clk);
    sfd_confirm <= 1'b1;
    @(posedge clk);
    sfd_confirm <= 1'b0;
    repeat (MEAN_WAIT) @(posedge clk);
    #1;
    if (cfo_res_valid !== 1'b1) fail("mean after the confirm", "valid", "not valid");
  endtask

  task automatic data_frame(longint word, bit payload);
    int whole_slips;
    cfg_payload  <= payload;
    data_payload = payload;
    open_frame(word);
    accumulate_confirm();
    whole_slips = model_count;
    repeat (12000) @(posedge clk);
    if (payload && !data_mode) fail("data rule after the mean", "on", "off");
    close_frame();
    cfg_payload  <= 1'b0;
    data_payload = 1'b0;
    if (model_count == whole_slips) fail("slips after the confirm", "some", "none");
  endtask


  // ==========================================================================
  // Closed-loop frame for the offset fit
  // ==========================================================================
  localparam real    TWO_PI    = 6.283185307179586;
  localparam real    FIT_AMP   = 1000.0;
  localparam integer FIT_SYM   = 124;
  localparam integer FIT_TPL   = 64;
  localparam integer FIT_WAIT  = 400;
  localparam integer FIT_DELAY = 83;
  localparam integer STS_DELAY = 165;
  localparam integer STS_LEAD  = 64;
  localparam integer STS_SUMS  = 32;
  localparam integer STS_STEP  = 128;
  localparam real    STS_AMP   = 200000.0;

  int     trace_file = 0;
  string  out_dir;
  bit     fit_watch = 1'b0;
  real    carrier = 0.0;
  real    true_word = 0.0;

  // Carrier phase against the NCO, in turns, one cycle of eight samples at a time. A window
  // reaches the unit FIT_DELAY cycles after the middle of its symbol left the rotator.
  real    carrier_log[256];
  byte unsigned carrier_at = 0;

  always @(posedge clk) begin
    carrier <= carrier + 8.0 * (true_word - real'($signed(cfo_nco_word))) / 16777216.0;
    carrier_log[carrier_at] <= carrier;
    carrier_at <= carrier_at + 1'b1;
  end

  function automatic real carrier_seen(int delay = FIT_DELAY);
    return carrier_log[8'(carrier_at - 8'(delay))];
  endfunction

  // One STS segment of partial sums from the RMARKER on, at its own channel phase
  task automatic sts_segment(real channel, real sigma);
    real value_i, value_q;
    sfd_commit <= 1'b1;
    sfd_rmarker <= {rfe_dly_cyc + NVU_CYC_W'(4), 10'd0};
    @(posedge clk);
    sfd_commit <= 1'b0;
    repeat (STS_LEAD) @(posedge clk);
    repeat (STS_SUMS) begin
      repeat (STS_STEP - 1) @(posedge clk);
      value_i = STS_AMP * $cos(TWO_PI * (carrier_seen(STS_DELAY) + channel)) + gauss(sigma * 200.0);
      value_q = STS_AMP * $sin(TWO_PI * (carrier_seen(STS_DELAY) + channel)) + gauss(sigma * 200.0);
      sts_part_valid <= 1'b1;
      sts_part_i <= {24'd0, 24'($rtoi(value_i))};
      sts_part_q <= {24'd0, 24'($rtoi(value_q))};
      @(posedge clk);
      sts_part_valid <= 1'b0;
    end
  endtask

  // Inputs of the fit, for the model check after the run
  always @(posedge clk) begin
    if (fit_watch) begin
      if (dut.frame_go) $fdisplay(trace_file, "begin %0d %0d", cycle, $signed(cfo_nco_word));
      if (cfo_nco_load) $fdisplay(trace_file, "load %0d %0d", cycle, $signed(cfo_nco_word));
      if (dut.fit_take)
        $fdisplay(trace_file, "take %0d %0d %0d %0d %0d", cycle, dut.fit_source,
                  $signed(dut.fit_angle), dut.fit_weight_h, dut.fit_weight_g);
    end
  end

  function automatic real gauss(real sigma);
    real total;
    total = 0.0;
    repeat (12) total += real'($urandom_range(1_000_000)) / 1_000_000.0;
    return (total - 6.0) * sigma;
  endfunction

  task automatic window(real sigma, output real value_i, output real value_q);
    value_i = FIT_AMP * $cos(TWO_PI * carrier_seen()) + gauss(sigma);
    value_q = FIT_AMP * $sin(TWO_PI * carrier_seen()) + gauss(sigma);
  endtask

  task automatic project(real value_i, real value_q, bit tpl);
    sfd_proj_valid <= 1'b1;
    sfd_proj_i <= 24'($rtoi(value_i / 256.0));
    sfd_proj_q <= 24'($rtoi(value_q / 256.0));
    sfd_proj_tpl <= tpl;
    @(posedge clk);
    sfd_proj_valid <= 1'b0;
  endtask

  // One symbol: wait its cycles, then the window of the symbol
  task automatic next_symbol(ref int symbol, input real sigma, output real value_i,
                             output real value_q);
    int cycles;
    cycles = ((symbol + 1) * FIT_SYM) / 8 - (symbol * FIT_SYM) / 8 - 1;
    repeat (cycles) @(posedge clk);
    symbol++;
    window(sigma, value_i, value_q);
  endtask

  task automatic fit_frame(real ppm, real sigma, int symbols, real sts_channel = -1.0);
    real prev_i, prev_q, win_i, win_q, tpl_i, tpl_q;
    int  symbol;
    int  count;
    real seen;
    cfg_prf <= 1'b0;
    cfg_code_len <= 1'b0;
    cfg_nco_init <= '0;
    cfg_cfo <= '0;
    cfg_sts_segs <= (sts_channel < 0.0) ? 2'd0 : 2'd1;
    true_word = ppm * 1e-6 * 13.0 * 16777216.0;
    seq_phase <= NVU_PH_RX_WAIT;
    @(posedge clk);
    seq_rx_start <= 1'b1;
    @(posedge clk);
    seq_rx_start <= 1'b0;
    seq_phase <= NVU_PH_RX_HUNT;
    repeat (256) @(posedge clk);
    fit_watch = 1'b1;
    acq_detect <= 1'b1;
    @(posedge clk);
    acq_detect <= 1'b0;
    seq_phase <= NVU_PH_RX_TRACK;

    // DIFF projections until the coarse word has settled
    symbol = 0;
    window(sigma, prev_i, prev_q);
    while (cfo_coarse_done !== 1'b1) begin
      next_symbol(symbol, sigma, win_i, win_q);
      project((win_i * prev_i + win_q * prev_q) * 8.0, (win_q * prev_i - win_i * prev_q) * 8.0,
              1'b0);
      prev_i = win_i;
      prev_q = win_q;
    end

    // Template from the next window, then projections onto it
    next_symbol(symbol, sigma, tpl_i, tpl_q);
    sfd_acc_start <= 1'b1;
    sfd_acc_time <= {rfe_dly_cyc + NVU_CYC_W'(CAPTURE_LAG), 3'b000};
    @(posedge clk);
    sfd_acc_start <= 1'b0;
    count = 1;
    repeat (symbols) begin
      next_symbol(symbol, sigma, win_i, win_q);
      project((win_i * tpl_i + win_q * tpl_q) / 4.0, (win_q * tpl_i - win_i * tpl_q) / 4.0, 1'b1);
      if (count < FIT_TPL) begin
        tpl_i += win_i;
        tpl_q += win_q;
        count++;
      end
    end
    sfd_confirm <= 1'b1;
    @(posedge clk);
    sfd_confirm <= 1'b0;
    if (sts_channel >= 0.0) sts_segment(sts_channel, sigma);
    repeat (FIT_WAIT) @(posedge clk);

    seq_phase <= NVU_PH_RX_END;
    @(posedge clk);
    seq_phase <= NVU_PH_IDLE;
    seq_frame_end <= 1'b1;
    @(posedge clk);
    seq_frame_end <= 1'b0;
    @(posedge clk);
    #1;
    fit_watch = 1'b0;
    $fdisplay(trace_file, "result %0d %0d %0d %0d", dut.fit_used_q, $signed(dut.fit_ppm_end_q),
              $signed(cfo_ppm), $signed(dut.loop_ppm));
    seen = real'($signed(cfo_ppm)) / 65536.0;
    cfg_sts_segs <= 2'd0;
    $display("fit frame %.3f ppm, sigma %.0f: CFO_PPM %.4f, loop word %.4f", ppm, sigma, seen,
             real'($signed(dut.loop_ppm)) / 65536.0);
    if (dut.fit_used_q !== 1'b1) fail("fit result at frame end", "valid", "not valid");
    if (sigma == 0.0 && (seen - ppm > 0.02 || ppm - seen > 0.02))
      fail("CFO_PPM of a clean frame", $sformatf("%.4f", ppm), $sformatf("%.4f", seen));
    repeat (HOLD_CYC) @(posedge clk);
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  // NCO_INIT stays within +-480 ppm (104,690 LSB). Slips then come no closer than 260 cycles,
  // so the 256-cycle spacing never defers one and the interval check holds.
  longint words[$] = '{104690, -104690, 8724, -8724, 0};

  task automatic run_test();
    case (test_name)
      "hold_ppm": begin
        words.push_back($signed($urandom_range(209380)) - 104690);
        words.push_back($signed($urandom_range(209380)) - 104690);
        foreach (words[w]) begin
          open_frame(words[w]);
          repeat (8000) @(posedge clk);
          close_frame();
          if (gap_min != 0 && gap_min < 4000 && slips_seen == 0)
            fail("slips in 8,000 cycles", "some", "none");
        end
      end
      "slip_sat": begin
        int held;
        open_frame(104690);
        held = 0;
        while (held < SAT_EXTRA) begin
          @(posedge clk);
          if (cfo_slip && model_count == CNT_MIN) held++;
        end
        close_frame();

        // a new frame clears the count
        open_frame(-8724);
        repeat (8000) @(posedge clk);
        close_frame();
        if (slips_seen == 0) fail("slips after saturation", "some", "none");
      end
      "data_slips": begin
        data_frame(8724, 1'b1);
        data_frame(-8724, 1'b1);
        data_frame(-17448, 1'b1);
        data_frame(8724, 1'b0);
        data_frame($signed($urandom_range(34896)) - 17448, 1'b1);
      end
      "fit": begin
        fit_frame(23.7, 0.0, 56);
        fit_frame(-31.2, 0.0, 56);
        fit_frame(17.9, 250.0, 56);
        fit_frame(-38.6, 250.0, 56);

        // STS partial sums half a turn from the template's phase
        fit_frame(12.4, 0.0, 56, 0.45);
        fit_frame(-27.3, 250.0, 56, 0.3);
      end
      default: fail("test name", "hold_ppm, slip_sat, data_slips or fit", test_name);
    endcase
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "hold_ppm";
    if (!$value$plusargs("seedname=%s", seed_name)) seed_name = "default";
    if (!$value$plusargs("outdir=%s", out_dir)) out_dir = ".";
    trace_file = $fopen({out_dir, "/fit_trace.txt"}, "w");
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    run_test();

    $fclose(trace_file);
    if (failures != 0) $fatal(1, "failed");
    $display("TEST PASSED");
    $finish;
  end

endmodule
