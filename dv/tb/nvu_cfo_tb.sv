// ============================================================================
// nvu_cfo_tb.sv : unit bench for nvu_cfo slips, reports and fit
// ============================================================================

`timescale 1ns / 1ps

module nvu_cfo_tb;

  `include "nvu_params.vh"

  localparam real    CLK_NS      = 16.0256;
  localparam integer CFO_HOLD    = 24;
  localparam longint SCALE_DFLT  = 19231;
  localparam longint SAMPLE      = 64'sd1 << 27;
  localparam longint MARGIN2     = 64'sd1 << 24;
  localparam integer DETECT_GAP  = 12;
  localparam integer CAPTURE_LAG = 120;
  localparam integer CNT_MAX     = 32767;
  localparam integer CNT_MIN     = -32768;
  localparam integer SAT_EXTRA   = 16;
  localparam integer HOLD_CYC    = 100;
  localparam integer SYM_CYC     = 64;
  localparam integer ACC_SYMS    = 24;
  localparam integer MEAN_CYC    = 35;
  localparam integer WIDTH_CYC   = 97;
  localparam integer STS_WIDTH_CYC = 80;
  localparam integer DLY_BACK    = 98;
  localparam integer SLIP_DELAY  = 96;
  localparam integer RING        = 16;
  localparam integer TPL_SYMS    = 64;
  localparam longint TERM_MAX    = 262143;
  localparam longint STEP_RD     = 2048;
  localparam integer MARK_PLAIN  = 0;
  localparam integer MARK_OWN    = 1;
  localparam integer MARK_BEFORE = 2;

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
  logic [NVU_PSR_W-1:0]   cfg_psr = 13'd64;
  logic [1:0]             cfg_sts_segs = 2'd0;
  logic [NVU_NCO_W-1:0]   cfg_nco_init = '0;
  logic [31:0]            cfg_cfo = '0;
  logic                   acq_detect = 1'b0;
  logic [NVU_CYC_W-1:0]   rfe_dly_cyc = '0;
  logic                   sfd_proj_valid = 1'b0;
  logic [23:0]            sfd_proj_i = '0;
  logic [23:0]            sfd_proj_q = '0;
  logic                   sfd_proj_tpl = 1'b0;
  logic                   sfd_acc_start = 1'b0;
  logic [NVU_SMPT_W-1:0]  sfd_acc_time = '0;
  logic                   sfd_acc_on = 1'b0;
  logic                   sfd_acc_sym = 1'b0;
  logic [15:0]            sfd_acc_neg = '0;
  logic [15:0]            sfd_acc_zero = '0;
  logic                   sfd_acc_wt = 1'b0;
  logic                   sfd_confirm = 1'b0;
  logic                   sfd_commit = 1'b0;
  logic                   sfd_restart = 1'b0;
  logic [NVU_TIME_W-1:0]  sfd_rmarker = '0;
  logic                   sfd_rmarker_skip = 1'b0;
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
  logic [31:0]            cfo_ppm;
  logic [NVU_NCO_W-1:0]   cfo_nco_end;
  logic [15:0]            cfo_res_mean;
  logic [7:0]             cfo_res_span;
  logic [15:0]            cfo_res_sts;
  logic [7:0]             cfo_span_sts;
  logic [15:0]            cfo_res_tpl;
  logic                   cfo_res_valid;
  logic [15:0]            cfo_res_live;
  logic [18:0]            cfo_drift_rx;
  logic [18:0]            cfo_drift_sts;
  logic                   cfo_drift_valid;

  always #(CLK_NS / 2.0) clk = ~clk;
  initial #1 rst_n = 1'b0;

  // Projections reach the unit only in the fit and hysteresis tests, so W stays on NCO_INIT elsewhere
  nvu_cfo dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .seq_phase      (seq_phase),
      .seq_abort      (seq_abort),
      .seq_rx_start   (seq_rx_start),
      .seq_frame_end  (seq_frame_end),
      .cfg_prf        (cfg_prf),
      .cfg_code_len   (cfg_code_len),
      .cfg_psr        (cfg_psr),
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
      .sfd_acc_sym    (sfd_acc_sym),
      .sfd_acc_neg    (sfd_acc_neg),
      .sfd_acc_zero   (sfd_acc_zero),
      .sfd_acc_wt     (sfd_acc_wt),
      .sfd_commit     (sfd_commit),
      .sfd_confirm    (sfd_confirm),
      .sfd_cancel     (1'b0),
      .sfd_restart    (sfd_restart),
      .sfd_rmarker    (sfd_rmarker),
      .sfd_rmarker_skip(sfd_rmarker_skip),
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
      .cfo_rate       (),
      .cfo_ppm        (cfo_ppm),
      .cfo_nco_end    (cfo_nco_end),
      .cfo_res_mean   (cfo_res_mean),
      .cfo_res_span   (cfo_res_span),
      .cfo_res_sts    (cfo_res_sts),
      .cfo_span_sts   (cfo_span_sts),
      .cfo_res_tpl    (cfo_res_tpl),
      .cfo_res_valid  (cfo_res_valid),
      .cfo_res_live   (cfo_res_live),
      .cfo_drift_rx   (cfo_drift_rx),
      .cfo_drift_sts  (cfo_drift_sts),
      .cfo_drift_valid(cfo_drift_valid)
  );

  // ==========================================================================
  // Run context
  // ==========================================================================
  string  test_name;
  string  seed_name;
  int     failures = 0;
  int     trace_file = 0;
  bit     fit_watch = 1'b0;
  bit     fit_begun = 1'b0;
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
  // Offset figure
  // ==========================================================================
  function automatic longint ppm_of(longint word);
    longint product;
    product = (word * SCALE_DFLT) >>> 6;
    if (product > 64'sh7FFF_FFFF) product = 64'sh7FFF_FFFF;
    if (product < -64'sh8000_0000) product = -64'sh8000_0000;
    return product;
  endfunction

  function automatic longint word_of_ppm(real ppm);
    return longint'(ppm * 1.0e-6 * 13.0 * 16777216.0);
  endfunction

  // ==========================================================================
  // Slip rule model
  // ==========================================================================
  // The model runs the rule of the offset tracker specification on the drift
  // rate that the unit forms from its frequency word, and predicts every slip
  // to the cycle. The rate is read from the unit because the ppm and rate
  // arithmetic has its own check (CFO_PPM).
  bit     watching = 1'b0;
  bit     m_run = 1'b0;
  longint m_res = 0;
  longint m_lo = 0;
  longint m_hi = 0;
  int     m_tpl_syms = 0;
  bit     m_arm_late = 1'b1;
  bit     m_arm_early = 1'b1;
  int     m_hold = 0;
  bit     m_ref_armed = 1'b0;
  longint m_ref_tag = 0;
  int     m_ref_age = -1;
  bit     m_enabled = 1'b0;
  bit     m_next_slip = 1'b0;
  bit     m_next_dir = 1'b0;
  longint m_values[$];
  int     model_count = 0;
  longint slips_seen = 0;
  longint margin_saves = 0;
  longint pairs = 0;
  bit     last_dir = 1'b0;
  longint last_slip = -1;

  // Accumulated cycles, per symbol, newest first
  longint acc_sum = 0;
  longint acc_count = 0;
  longint acc_sq = 0;
  longint sym_sums[$];
  longint sym_sqs[$];
  longint sym_counts[$];
  bit     sym_first = 1'b0;
  bit     ring_on = 1'b0;
  bit     sym_tpl[$];
  longint tpl_sum = 0;
  longint tpl_count = 0;
  longint live_checks = 0;
  int     restarts_seen = 0;
  bit     sym_slips[$];
  int     slipped_last = 0;
  longint last_taken = 0;

  // Time and slip count of the delayed cycles, summed like the residual
  longint k_values[$];
  longint m_k = 0;
  longint t_prev = 0;
  bit     t_run = 1'b0;
  longint acc_tsum = 0;
  longint acc_ksum = 0;
  longint sym_tsums[$];
  longint sym_ksums[$];
  longint sym_firsts[$];
  longint sym_lasts[$];
  bit     mark_armed = 1'b0;
  bit     mark_seen = 1'b0;
  longint mark_tag = 0;
  longint mark_age = 0;
  longint mark_t = 0;
  longint mark_k = 0;
  longint mark_r = 0;
  longint mark_cycle = 0;
  longint mark_bound = 0;
  longint mark_lane = 0;
  longint mark_skip = 0;
  bit     mark_due = 1'b0;
  longint slip_tags[$];
  longint slip_signs[$];
  longint mark_checks = 0;
  longint mark_moved = 0;
  longint sts_n = 0;
  longint sts_tsum = 0;
  longint sts_ksum = 0;
  longint sts_rsum = 0;
  longint sts_sq = 0;
  longint sts_last_at = -1;
  longint width_due = -1;
  longint width_expected = 0;
  longint widths_checked = 0;

  function automatic longint sext32(longint value);
    return longint'($signed(value[31:0]));
  endfunction

  function automatic longint value_at(int back);
    if (m_values.size() < back) return 0;
    return m_values[m_values.size()-back];
  endfunction

  function automatic longint slips_at(int back);
    if (k_values.size() < back) return 0;
    return k_values[k_values.size()-back];
  endfunction

  // Slips of the frame whose first sample lies at or before the whole sample bound
  function automatic longint slips_inside(longint bound);
    longint total;
    total = 0;
    foreach (slip_tags[i]) if (8 * slip_tags[i] <= bound) total += slip_signs[i];
    return total;
  endfunction

  always @(posedge clk) begin
    longint lead;
    longint rate;
    longint taken;
    bit     late;
    bit     early;
    bit     slip_now;
    longint t_now;
    longint k_taken;
    longint d;

    // The unit's slip of this cycle against the prediction of the last
    if (watching) begin
      if (cfo_slip !== m_next_slip)
        fail("slip cycle", m_next_slip ? "slip" : "none", cfo_slip ? "slip" : "none");
      else if (cfo_slip && cfo_slip_dir !== m_next_dir)
        fail("slip direction", m_next_dir ? "SKIP" : "REPEAT", cfo_slip_dir ? "SKIP" : "REPEAT");
      if (cfo_slip) begin
        if (last_slip >= 0 && cfo_slip_dir != last_dir) pairs++;
        last_dir = cfo_slip_dir;
        last_slip = cycle;
        slips_seen++;
        if (cfo_slip_dir && model_count > CNT_MIN) model_count--;
        if (!cfo_slip_dir && model_count < CNT_MAX) model_count++;
      end
      if ($signed(cfo_slip_cnt) != model_count)
        fail("slip count", $sformatf("%0d", model_count), $sformatf("%0d", $signed(cfo_slip_cnt)));
    end

    // A slip applies from lane 0 of the delayed cycle that carries this cycle's samples
    if (cfo_slip) begin
      slip_tags.push_back(longint'(rfe_dly_cyc) + SLIP_DELAY);
      slip_signs.push_back(cfo_slip_dir ? -1 : 1);
    end

    // One cycle of the rule; detection starts the model and the frame end stops it
    m_next_slip = 1'b0;
    if (seq_frame_end || seq_abort) m_run = 1'b0;
    if (acq_detect && seq_phase == NVU_PH_RX_HUNT) begin
      model_begin();
    end else if (m_run) begin
      rate = longint'($signed(dut.u_drift.rate_q));
      lead = 2 * m_res - ((m_lo + m_hi) <<< 16);
      late = m_arm_late ? (lead >= SAMPLE) : (lead >= SAMPLE + MARGIN2);
      early = m_arm_early ? (lead <= -SAMPLE) : (lead <= -SAMPLE - MARGIN2);
      slip_now = m_enabled && !sfd_restart && m_hold == 0 && (late || early);
      if (m_enabled && m_hold == 0 && !slip_now &&
          ((!m_arm_late && lead >= SAMPLE) || (!m_arm_early && lead <= -SAMPLE)))
        margin_saves++;
      m_values.push_back(m_res >>> 16);
      if (m_values.size() > 4 * DLY_BACK) void'(m_values.pop_front());

      // Live residual of the delayed samples of this cycle
      if (m_values.size() >= DLY_BACK - 1) begin
        live_checks++;
        if (longint'($signed(cfo_res_live)) != (value_at(DLY_BACK - 1) + 8) >>> 4)
          fail("live residual", $sformatf("%0d", (value_at(DLY_BACK - 1) + 8) >>> 4),
               $sformatf("%0d", $signed(cfo_res_live)));
      end
      k_values.push_back(m_k);
      if (k_values.size() > 4 * DLY_BACK) void'(k_values.pop_front());
      if (slip_now) m_k += late ? 1 : -1;

      // T of this cycle, restarted by the capture
      if (m_ref_armed && !sfd_acc_start && !sfd_restart && longint'(rfe_dly_cyc) == m_ref_tag) begin
        t_now = 0;
        t_run = 1'b1;
      end else if (t_run) begin
        t_now = (t_prev < (1 << 20) - 1) ? t_prev + 1 : t_prev;
      end else begin
        t_now = 0;
      end
      k_taken = slips_at(DLY_BACK);
      if (m_ref_age == 0) begin
        m_arm_late  = 1'b1;
        m_arm_early = 1'b1;
      end else if (slip_now) begin
        if (late) m_arm_early = 1'b0;
        else m_arm_late = 1'b0;
      end else begin
        if (lead >= MARGIN2 - SAMPLE) m_arm_early = 1'b1;
        if (lead <= SAMPLE - MARGIN2) m_arm_late = 1'b1;
      end
      if (slip_now) m_hold = NVU_SLIP_MIN_CYC - 1;
      else if (m_hold > 0) m_hold--;
      m_next_slip = slip_now;
      m_next_dir = early && !late;
      m_res = sext32(m_res + rate - (slip_now ? (late ? SAMPLE : -SAMPLE) : 0));

      // Accumulated cycle: the value that the delayed stream carried one cycle back
      taken = value_at(DLY_BACK);
      if (sfd_acc_start) begin
        m_lo = 0;
        m_hi = 0;
        m_tpl_syms = 0;
      end else if (sfd_acc_on) begin
        // the reference range covers the first 64 entered symbols, the span all of them
        if (sym_first) m_tpl_syms++;
        if (m_tpl_syms <= TPL_SYMS) begin
          m_lo = (m_tpl_syms == 1 && sym_first) || taken < m_lo ? taken : m_lo;
          m_hi = (m_tpl_syms == 1 && sym_first) || taken > m_hi ? taken : m_hi;
        end
        if (m_tpl_syms >= 1 && m_tpl_syms <= TPL_SYMS) begin
          tpl_sum += taken;
          tpl_count++;
        end
        acc_sum += taken;
        acc_sq += taken * taken;
        acc_count++;
        acc_tsum += t_prev;
        acc_ksum += k_taken;
        if (ring_on && sym_first) begin
          sym_sums.push_front(taken);
          sym_sqs.push_front(taken * taken);
          sym_counts.push_front(1);
          sym_tpl.push_front(m_tpl_syms <= TPL_SYMS);
          sym_slips.push_front(1'b0);
          sym_tsums.push_front(t_prev);
          sym_ksums.push_front(k_taken);
          sym_firsts.push_front(cycle - 1);
          sym_lasts.push_front(cycle - 1);
        end else if (sym_sums.size() > 0) begin
          sym_sums[0] += taken;
          sym_sqs[0] += taken * taken;
          sym_counts[0]++;
          sym_tsums[0] += t_prev;
          sym_ksums[0] += k_taken;
          sym_lasts[0] = cycle - 1;
          if (taken - last_taken > 1024 || last_taken - taken > 1024) sym_slips[0] = 1'b1;
        end
        last_taken = taken;
      end else if (ring_on && sym_first) begin
        sym_sums.push_front(0);
        sym_sqs.push_front(0);
        sym_counts.push_front(0);
        sym_tpl.push_front(1'b0);
        sym_slips.push_front(1'b0);
        sym_tsums.push_front(0);
        sym_ksums.push_front(0);
        sym_firsts.push_front(-1);
        sym_lasts.push_front(-1);
      end
      sym_first = sfd_acc_sym;
      if (sfd_confirm) ring_on = 1'b0;

      // RMARKER capture and the STS set that follows it
      if (sfd_confirm) begin
        sts_n = 0;
        sts_tsum = 0;
        sts_ksum = 0;
        sts_rsum = 0;
        sts_sq = 0;
        sts_last_at = -1;
      end
      if (mark_seen) begin
        mark_age++;
        d = mark_age % 4160;
        if (mark_age < 4160 * longint'(cfg_sts_segs == 2'd3 ? 4 : cfg_sts_segs) && d >= 64) begin
          sts_n++;
          sts_tsum += t_now;
          sts_ksum += slips_at(DLY_BACK - 1);
          sts_rsum += value_at(DLY_BACK - 1);
          sts_sq += value_at(DLY_BACK - 1) * value_at(DLY_BACK - 1);
          if (mark_age == 4160 * longint'(cfg_sts_segs == 2'd3 ? 4 : cfg_sts_segs) - 1)
            sts_last_at = cycle;
        end
      end

      // The preamble width is written exactly WIDTH_CYC cycles after the confirm, which the
      // weights follow by two cycles
      if (sfd_acc_wt) begin
        width_due = cycle + WIDTH_CYC - 2;
        width_expected = weighted_width(sfd_acc_neg, sfd_acc_zero);
      end
      if (width_due >= 0 && cycle == width_due - 1 && cfo_res_span !== 8'd0)
        fail("width before its latency", "0", $sformatf("%0d", cfo_res_span));
      if (width_due >= 0 && cycle == width_due) begin
        if (longint'(cfo_res_span) != width_expected)
          fail("smear width at its latency", $sformatf("%0d", width_expected),
               $sformatf("%0d", cfo_res_span));
        widths_checked++;
        width_due = -1;
      end

      // The STS width is written exactly STS_WIDTH_CYC cycles after the last cycle of the set
      if (sts_last_at >= 0 && cycle == sts_last_at + STS_WIDTH_CYC - 1 && cfo_span_sts !== 8'd0)
        fail("STS width before its latency", "0", $sformatf("%0d", cfo_span_sts));
      if (sts_last_at >= 0 && cycle == sts_last_at + STS_WIDTH_CYC) begin
        if (longint'(cfo_span_sts) != width_of(sts_n, sts_rsum, sts_sq))
          fail("STS width at its latency", $sformatf("%0d", width_of(sts_n, sts_rsum, sts_sq)),
               $sformatf("%0d", cfo_span_sts));
        widths_checked++;
        sts_last_at = -1;
      end
      if (sfd_commit) begin
        mark_armed = 1'b1;
        mark_tag = longint'(sfd_rmarker[NVU_TIME_W-1:10]);
      end else if (mark_armed && longint'(rfe_dly_cyc) == mark_tag) begin
        mark_armed = 1'b0;
        mark_seen = 1'b1;
        mark_age = 0;
        mark_cycle = cycle;
        mark_t = t_now;
        mark_lane = longint'(sfd_rmarker[9:7]);
        mark_skip = longint'(sfd_rmarker_skip);
        mark_bound = 8 * mark_tag + mark_lane + mark_skip;
        mark_k = slips_inside(mark_bound);
        if (slips_inside(8 * mark_tag + 7) != slips_at(DLY_BACK - 1))
          fail("bench slip tags against K of the capture cycle",
               $sformatf("%0d", slips_at(DLY_BACK - 1)), $sformatf("%0d", slips_inside(8 * mark_tag + 7)));
        if (mark_k != slips_at(DLY_BACK - 1)) mark_moved++;
        mark_r = (value_at(DLY_BACK - 1) - STEP_RD * (mark_k - slips_at(DLY_BACK - 1)) + 8) >>> 4;
        mark_due = 1'b1;
      end else if (mark_due) begin
        // r_m and K_m are registered in the cycle after the capture
        mark_due = 1'b0;
        mark_checks++;
        if (longint'($signed(dut.res_rmarker)) != mark_r)
          fail("residual at the RMARKER", $sformatf("%0d", mark_r),
               $sformatf("%0d", $signed(dut.res_rmarker)));
        if (longint'($signed(dut.time_mark_slips)) != mark_k)
          fail("slips inside the RMARKER", $sformatf("%0d", mark_k),
               $sformatf("%0d", $signed(dut.time_mark_slips)));
      end
      if (fit_watch && m_ref_armed && !sfd_acc_start && !sfd_restart &&
          longint'(rfe_dly_cyc) == m_ref_tag)
        $fdisplay(trace_file, "capture %0d", cycle);
      t_prev = t_now;

      // Reference capture, the re-arm a cycle later and the slip enable a cycle after that
      if (m_ref_age >= 0 && m_ref_age < 2) m_ref_age++;
      if (m_ref_age == 1) m_enabled = 1'b1;

      // A restart drops the accumulation and its slip reference, R runs on
      if (sfd_restart) begin
        restarts_seen++;
        ring_on = 1'b0;
        drop_reference();
        clear_accumulation();
      end
      if (sfd_acc_start) begin
        m_ref_tag   = longint'(sfd_acc_time[NVU_SMPT_W-1:3]);
        m_ref_armed = 1'b1;
        ring_on     = 1'b1;
        clear_accumulation();
      end else if (m_ref_armed && longint'(rfe_dly_cyc) == m_ref_tag) begin
        m_ref_armed = 1'b0;
        m_ref_age   = 0;
      end
    end
  end

  function automatic void clear_accumulation();
    sym_sums.delete();
    sym_sqs.delete();
    sym_counts.delete();
    sym_tpl.delete();
    sym_slips.delete();
    sym_tsums.delete();
    sym_ksums.delete();
    sym_firsts.delete();
    sym_lasts.delete();
    acc_sum   = 0;
    acc_count = 0;
    acc_sq    = 0;
    acc_tsum  = 0;
    acc_ksum  = 0;
    tpl_sum   = 0;
    tpl_count = 0;
  endfunction

  function automatic void widths_all_checked();
    if (width_due >= 0 || sts_last_at >= 0)
      fail("widths checked at their latency", "all", "frame over before the write");
  endfunction

  // Slip reference, residual range, marks and STS sums, dropped at a frame start and a restart
  function automatic void drop_reference();
    m_enabled   = 1'b0;
    m_ref_age   = -1;
    m_ref_armed = 1'b0;
    m_lo        = 0;
    m_hi        = 0;
    m_tpl_syms  = 0;
    model_count = 0;
    mark_armed  = 1'b0;
    mark_seen   = 1'b0;
    mark_due    = 1'b0;
    sts_n       = 0;
    sts_tsum    = 0;
    sts_ksum    = 0;
    sts_rsum    = 0;
    sts_sq      = 0;
    sts_last_at = -1;
    width_due   = -1;
  endfunction

  // Model frame start at acq_detect: R is zero from the next cycle
  function automatic void model_begin();
    widths_all_checked();
    drop_reference();
    m_run       = 1'b1;
    m_res       = 0;
    m_arm_late  = 1'b1;
    m_arm_early = 1'b1;
    m_hold      = 0;
    m_values.delete();
    k_values.delete();
    slip_tags.delete();
    slip_signs.delete();
    m_k = 0;
    t_prev = 0;
    t_run = 1'b0;
    slips_seen  = 0;
    pairs       = 0;
    last_slip   = -1;
    margin_saves = 0;
  endfunction

  // ==========================================================================
  // Mean model
  // ==========================================================================
  function automatic longint mean_of(longint total, longint count);
    longint quotient;
    longint magnitude;
    if (count <= 0) return 0;
    magnitude = total < 0 ? -total : total;
    quotient = (magnitude + 8 * count) / (16 * count);
    if (quotient > 32767) quotient = 32767;
    return total < 0 ? -quotient : quotient;
  endfunction

  function automatic longint weighted_mean(logic [15:0] neg, logic [15:0] zero);
    longint total;
    longint count;
    total = acc_sum;
    count = acc_count;
    for (int i = 0; i < RING && i < sym_sums.size(); i++) begin
      if (neg[i]) begin
        total -= 2 * sym_sums[i];
        count -= 2 * sym_counts[i];
      end else if (zero[i]) begin
        total -= sym_sums[i];
        count -= sym_counts[i];
      end
    end
    return mean_of(total, count);
  endfunction

  // The template holds the first 64 symbols, each at its CIR weight
  function automatic longint weighted_tpl_mean(logic [15:0] neg, logic [15:0] zero);
    longint total;
    longint count;
    total = tpl_sum;
    count = tpl_count;
    for (int i = 0; i < RING && i < sym_sums.size(); i++) begin
      if (!sym_tpl[i]) continue;
      if (neg[i]) begin
        total -= 2 * sym_sums[i];
        count -= 2 * sym_counts[i];
      end else if (zero[i]) begin
        total -= sym_sums[i];
        count -= sym_counts[i];
      end
    end
    return mean_of(total, count);
  endfunction

  // ==========================================================================
  // Smear width model
  // ==========================================================================
  // sqrt(12 x variance) of the weighted residuals, rounded to 1/128 sample. The root starts from
  // a floating-point estimate and is corrected on 128-bit integers.
  function automatic longint width_of(longint count, longint total, longint square,
                                      bit limited = 1'b1);
    logic signed [127:0] variance;
    logic signed [127:0] radicand;
    logic signed [127:0] root;
    real estimate;
    longint width;
    if (count <= 0) return 0;
    variance = 128'(count) * 128'(square) - 128'(total) * 128'(total);
    if (variance <= 0) return 0;
    radicand = 12 * variance;
    estimate = $sqrt(real'(longint'(radicand >>> 24)) * 16777216.0 + real'(longint'(radicand[23:0])));
    root = 128'(longint'(estimate));
    while (root * root > radicand) root--;
    while ((root + 1) * (root + 1) <= radicand) root++;
    width = longint'((root + 128'(8 * count)) / 128'(16 * count));
    return (limited && width > 255) ? 255 : width;
  endfunction

  function automatic longint weighted_width(logic [15:0] neg, logic [15:0] zero,
                                            bit limited = 1'b1);
    longint total;
    longint count;
    longint square;
    total = acc_sum;
    count = acc_count;
    square = acc_sq;
    for (int i = 0; i < RING && i < sym_sums.size(); i++) begin
      int loss;
      loss = neg[i] ? 2 : zero[i] ? 1 : 0;
      total -= loss * sym_sums[i];
      count -= loss * sym_counts[i];
      square -= loss * sym_sqs[i];
    end
    return width_of(count, total, square, limited);
  endfunction

  // ==========================================================================
  // Drift term model
  // ==========================================================================
  function automatic longint term_of(longint n, longint time_sum, longint slip_sum, longint rate);
    longint a;
    longint b;
    longint x;
    longint magnitude;
    longint quotient;
    if (n <= 0) return 0;
    a = n * mark_t - time_sum;
    b = n * mark_k - slip_sum;
    x = rate * a - (b <<< 27);
    magnitude = x < 0 ? -x : x;
    // Floored at 1/1024 sample, so a negative term rounds its magnitude up
    quotient = x < 0 ? (magnitude + (n <<< 17) - 1) / (n <<< 17) : magnitude / (n <<< 17);
    if (quotient > TERM_MAX) quotient = TERM_MAX;
    return x < 0 ? -quotient : quotient;
  endfunction

  function automatic longint sat_term(longint value);
    return value > TERM_MAX ? TERM_MAX : value < -TERM_MAX ? -TERM_MAX : value;
  endfunction

  // With the fit the rate comes from CFO_PPM, which holds P_f after the frame. Without it the
  // terms are the residual differences, which the rate of an open-loop word must reproduce.
  task automatic check_drift(longint ppm, bit fitted, logic [15:0] neg, logic [15:0] zero,
                             longint open_word = 0);
    longint count, time_sum, slip_sum, total;
    longint rate;
    longint exp_rx, exp_sts, alt_rx, alt_sts;
    count = acc_count;
    total = acc_sum;
    time_sum = acc_tsum;
    slip_sum = acc_ksum;
    for (int i = 0; i < RING && i < sym_sums.size(); i++) begin
      int loss;
      loss = neg[i] ? 2 : zero[i] ? 1 : 0;
      count -= loss * sym_counts[i];
      total -= loss * sym_sums[i];
      time_sum -= loss * sym_tsums[i];
      slip_sum -= loss * sym_ksums[i];
    end
    rate = -((ppm * 17180) >>> 20);
    if (fitted) begin
      exp_rx  = term_of(count, time_sum, slip_sum, rate);
      exp_sts = term_of(sts_n, sts_tsum, sts_ksum, rate);
    end else begin
      exp_rx  = sat_term(8 * (mark_r - mean_of(total, count)));
      exp_sts = sat_term(8 * (mark_r - mean_of(sts_rsum, sts_n)));
      rate    = -((ppm_of(open_word) * 17180) >>> 20);
      alt_rx  = term_of(count, time_sum, slip_sum, rate);
      alt_sts = term_of(sts_n, sts_tsum, sts_ksum, rate);
      // r_m and the means are rounded to 1/128 sample, the rate form is floored at 1/1024
      if (alt_rx - exp_rx > 17 || exp_rx - alt_rx > 17 || (sts_n > 0 &&
          (alt_sts - exp_sts > 17 || exp_sts - alt_sts > 17)))
        fail("open-loop drift terms against the rate of the word",
             $sformatf("%0d %0d", exp_rx, exp_sts), $sformatf("%0d %0d", alt_rx, alt_sts));
    end
    for (int i = sym_sums.size() - 1; i >= 0; i--) begin
      if (sym_counts[i] > 0)
        $fdisplay(trace_file, "acc %0d %0d %0d", sym_firsts[i], sym_lasts[i],
                  i < RING ? (neg[i] ? -1 : zero[i] ? 0 : 1) : 1);
    end
    $fdisplay(trace_file, "rmarker %0d %0d %0d %0d %0d %0d %0d", mark_cycle, sts_n > 0 ? 1 : 0,
              mark_r, $signed(cfo_res_mean), $signed(cfo_res_sts), mark_lane, mark_skip);
    $fdisplay(trace_file, "drift %0d %0d %0d", cfo_drift_valid, $signed(cfo_drift_rx),
              $signed(cfo_drift_sts));
    if (cfo_drift_valid !== 1'b1) fail("drift terms valid", "1", $sformatf("%b", cfo_drift_valid));
    check_sts_set();
    if (longint'($signed(cfo_drift_rx)) != exp_rx)
      fail("RX drift term", $sformatf("%0d", exp_rx), $sformatf("%0d", $signed(cfo_drift_rx)));
    if (longint'($signed(cfo_drift_sts)) != exp_sts)
      fail("STS drift term", $sformatf("%0d", exp_sts), $sformatf("%0d", $signed(cfo_drift_sts)));
    $display("drift terms %0d and %0d (fit %0d), %0d weighted cycles, %0d STS cycles, slips %0d",
             $signed(cfo_drift_rx), $signed(cfo_drift_sts), fitted, count, sts_n, mark_k);
  endtask

  // Mean and width of the STS set, held after the frame
  task automatic check_sts_set();
    longint expected_width;
    expected_width = width_of(sts_n, sts_rsum, sts_sq);
    if (longint'(cfo_span_sts) != expected_width)
      fail("STS width", $sformatf("%0d", expected_width), $sformatf("%0d", cfo_span_sts));
    if (longint'($signed(cfo_res_sts)) != mean_of(sts_rsum, sts_n))
      fail("STS mean residual", $sformatf("%0d", mean_of(sts_rsum, sts_n)),
           $sformatf("%0d", $signed(cfo_res_sts)));
    $display("STS set: %0d cycles, mean %0d, width %0d", sts_n, $signed(cfo_res_sts), cfo_span_sts);
  endtask

  // ==========================================================================
  // Frame steps
  // ==========================================================================
  task automatic open_frame(longint word, bit hold);
    nco_now = word;
    cfg_nco_init <= word[NVU_NCO_W-1:0];
    cfg_cfo <= hold ? (32'd1 << CFO_HOLD) : cfg_cfo_loop;
    seq_phase <= NVU_PH_RX_WAIT;
    @(posedge clk);
    seq_rx_start <= 1'b1;
    @(posedge clk);
    seq_rx_start <= 1'b0;
    seq_phase <= NVU_PH_RX_HUNT;
    repeat (DETECT_GAP) @(posedge clk);
    acq_detect <= 1'b1;
    @(posedge clk);
    watching = 1'b1;
    acq_detect <= 1'b0;
    seq_phase <= NVU_PH_RX_TRACK;
  endtask

  // The tag read here is the one of the cycle before the start, so the capture
  // comes CAPTURE_LAG - 1 cycles after it and the first symbol starts there.
  task automatic start_accumulation();
    sfd_acc_start <= 1'b1;
    sfd_acc_time <= {rfe_dly_cyc + NVU_CYC_W'(CAPTURE_LAG), 3'b000};
    @(posedge clk);
    sfd_acc_start <= 1'b0;
    repeat (CAPTURE_LAG - 2) @(posedge clk);
  endtask

  // Symbols of SYM_CYC cycles from the capture cycle on; the first starts there
  task automatic accumulate(int symbols);
    for (int k = 0; k < symbols; k++) begin
      sfd_acc_sym <= 1'b1;
      @(posedge clk);
      sfd_acc_sym <= 1'b0;
      sfd_acc_on <= 1'b1;
      repeat (SYM_CYC - 1) @(posedge clk);
    end
    sfd_acc_sym <= 1'b1;
    @(posedge clk);
    sfd_acc_sym <= 1'b0;
    sfd_acc_on <= 1'b0;
  endtask

  task automatic confirm(logic [15:0] neg, logic [15:0] zero);
    longint expected_mean;
    longint expected_tpl;
    longint expected_width;
    longint waited;
    sfd_confirm <= 1'b1;
    @(posedge clk);
    sfd_confirm <= 1'b0;
    @(posedge clk);
    sfd_acc_wt <= 1'b1;
    sfd_acc_neg <= neg;
    sfd_acc_zero <= zero;
    @(posedge clk);
    sfd_acc_wt <= 1'b0;
    expected_mean = weighted_mean(neg, zero);
    expected_tpl = weighted_tpl_mean(neg, zero);
    expected_width = weighted_width(neg, zero);
    waited = 3;
    #1;
    while (cfo_res_valid !== 1'b1 && waited < MEAN_CYC + 8) begin
      @(posedge clk);
      #1;
      waited++;
    end
    if (waited != MEAN_CYC)
      fail("mean latency after the confirm", $sformatf("%0d", MEAN_CYC), $sformatf("%0d", waited));
    if (longint'($signed(cfo_res_mean)) != expected_mean)
      fail("weighted mean residual", $sformatf("%0d", expected_mean),
           $sformatf("%0d", $signed(cfo_res_mean)));
    if (longint'($signed(cfo_res_tpl)) != expected_tpl)
      fail("template mean residual", $sformatf("%0d", expected_tpl),
           $sformatf("%0d", $signed(cfo_res_tpl)));
    $display("mean %0d (unweighted %0d), template %0d, width %0d (unweighted %0d), %0d symbols",
             $signed(cfo_res_mean), mean_of(acc_sum, acc_count), $signed(cfo_res_tpl), expected_width,
             width_of(acc_count, acc_sum, acc_sq), sym_sums.size());
  endtask

  task automatic close_frame(bit hold);
    longint expected_ppm;
    seq_phase <= NVU_PH_RX_END;
    @(posedge clk);
    seq_phase <= NVU_PH_IDLE;
    seq_frame_end <= 1'b1;
    @(posedge clk);
    seq_frame_end <= 1'b0;
    @(posedge clk);
    #1;
    if (hold) begin
      expected_ppm = ppm_of(nco_now);
      if ($signed(cfo_ppm) != expected_ppm)
        fail("CFO_PPM of an open-loop frame", $sformatf("%0d", expected_ppm),
             $sformatf("%0d", $signed(cfo_ppm)));
      if (cfo_nco_end != nco_now[NVU_NCO_W-1:0])
        fail("NCO word at frame end", $sformatf("%0d", nco_now[NVU_NCO_W-1:0]),
             $sformatf("%0d", cfo_nco_end));
    end
    $display("frame NCO_INIT %0d: %0d slips, count %0d, ppm %0d, %0d slip pairs", nco_now,
             slips_seen, $signed(cfo_slip_cnt), $signed(cfo_ppm), pairs);
    repeat (HOLD_CYC) begin
      if ($signed(cfo_slip_cnt) != model_count)
        fail("slip count after the frame", $sformatf("%0d", model_count),
             $sformatf("%0d", $signed(cfo_slip_cnt)));
      if (cfo_slip) fail("slip from an idle unit", "none", "slip");
      @(posedge clk);
      #1;
    end
    watching = 1'b0;
  endtask

  // ==========================================================================
  // Loop stimulus
  // ==========================================================================
  logic [31:0] cfg_cfo_loop = 32'h0040_0000;

  task automatic projection(bit template, longint angle);
    real phase;
    phase = real'(angle) * 6.283185307179586 / 65536.0;
    sfd_proj_valid <= 1'b1;
    sfd_proj_tpl <= template;
    sfd_proj_i <= 24'($rtoi(100000.0 * $cos(phase)));
    sfd_proj_q <= 24'($rtoi(100000.0 * $sin(phase)));
    @(posedge clk);
    sfd_proj_valid <= 1'b0;
    repeat (SYM_CYC - 1) @(posedge clk);
  endtask

  // Angle that moves the integral by delta at the last gear (KI = 4, RB of N = 508)
  function automatic longint angle_for(longint delta);
    return (delta * 16 * 65536) / 33026;
  endfunction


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

  string  out_dir;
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
    sfd_rmarker_skip <= 1'b0;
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
    if (!fit_watch) fit_begun = 1'b0;
    if (fit_watch && dut.frame_go) fit_begun = 1'b1;
    if (fit_begun) begin
      if (dut.frame_go) $fdisplay(trace_file, "begin %0d %0d", cycle, $signed(cfo_nco_word));
      if (cfo_nco_load) $fdisplay(trace_file, "load %0d %0d", cycle, $signed(cfo_nco_word));
      if (dut.fit_take)
        $fdisplay(trace_file, "take %0d %0d %0d %0d %0d", cycle, dut.fit_source,
                  $signed(dut.fit_angle), dut.fit_weight_h, dut.fit_weight_g);
      if (cfo_slip) $fdisplay(trace_file, "slip %0d %0d", cycle, cfo_slip_dir ? -1 : 1);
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

  task automatic fit_frame(real ppm, real sigma, int symbols, real sts_channel = -1.0,
                           real init_ppm = 0.0, bit cir = 1'b0, logic [15:0] neg = '0,
                           int restart_after = 0, int mark_place = MARK_PLAIN);
    real prev_i, prev_q, win_i, win_q, tpl_i, tpl_q;
    int  symbol;
    int  count;
    int  projected;
    real seen;
    cfg_prf <= 1'b0;
    cfg_code_len <= 1'b0;
    cfg_nco_init <= NVU_NCO_W'(word_of_ppm(init_ppm));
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
    projected = 0;
    fork
      begin
        repeat (symbols) begin
          next_symbol(symbol, sigma, win_i, win_q);
          project((win_i * tpl_i + win_q * tpl_q) / 4.0, (win_q * tpl_i - win_i * tpl_q) / 4.0,
                  1'b1);
          if (count < FIT_TPL) begin
            tpl_i += win_i;
            tpl_q += win_q;
            count++;
          end

          // Re-centre: the template and the accumulation start again from the next window
          projected++;
          if (projected == restart_after) begin
            sfd_restart <= 1'b1;
            sfd_acc_start <= 1'b1;
            sfd_acc_time <= {rfe_dly_cyc + NVU_CYC_W'(CAPTURE_LAG), 3'b000};
            @(posedge clk);
            sfd_restart <= 1'b0;
            sfd_acc_start <= 1'b0;
            #1;
            if (cfo_coarse_done !== 1'b1) fail("coarse done after a restart", "1", "0");
            if (cfo_slip_cnt !== 16'd0) fail("slip count after a restart", "0", "not 0");
            next_symbol(symbol, sigma, tpl_i, tpl_q);
            count = 1;
          end
        end
      end
      begin
        // CIR symbols of SYM_CYC cycles from the capture on, about as long as the projections
        if (cir) begin
          repeat (CAPTURE_LAG - 2) @(posedge clk);
          accumulate((symbols * FIT_SYM) / (8 * SYM_CYC) - 1);
        end
      end
    join
    if (cir) begin
      confirm(neg, '0);
    end else begin
      sfd_confirm <= 1'b1;
      @(posedge clk);
      sfd_confirm <= 1'b0;
      @(posedge clk);
      sfd_acc_wt <= 1'b1;
      @(posedge clk);
      sfd_acc_wt <= 1'b0;
    end
    if (sts_channel >= 0.0) begin
      sts_segment(sts_channel, sigma);
    end else if (cir && mark_place != MARK_PLAIN) begin
      commit_at_slip(mark_place);
    end else if (cir) begin
      sfd_commit <= 1'b1;
      sfd_rmarker <= {rfe_dly_cyc + NVU_CYC_W'(40), 10'd0};
      sfd_rmarker_skip <= 1'b0;
      @(posedge clk);
      sfd_commit <= 1'b0;
    end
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
    // Points from before a restart sit on another template phase and pull a clean fit off
    if (restart_after > 0 && sigma == 0.0 && (seen - ppm > 0.005 || ppm - seen > 0.005))
      fail("CFO_PPM of a clean re-centred frame", $sformatf("%.4f", ppm), $sformatf("%.4f", seen));
    if (cir) check_drift(longint'($signed(cfo_ppm)), 1'b1, neg, '0);
    repeat (HOLD_CYC) @(posedge clk);
  endtask

  // Commit in the cycle of the next slip, with the RMARKER where nvu_sfd leaves it: moved by a
  // slip on its own sample (a SKIP leaves it on lane 7 of the cycle before, with the skip bit),
  // or unmoved on lane 7 of the cycle before the slip
  task automatic commit_at_slip(int place);
    longint tag;
    do begin
      @(posedge clk);
      #1;
    end while (cfo_slip !== 1'b1);
    tag = longint'(rfe_dly_cyc) + SLIP_DELAY;
    sfd_commit <= 1'b1;
    if (place == MARK_OWN && cfo_slip_dir == NVU_SLIP_REPEAT) begin
      sfd_rmarker <= {NVU_CYC_W'(tag), 3'd1, 7'd0};
      sfd_rmarker_skip <= 1'b0;
    end else begin
      sfd_rmarker <= {NVU_CYC_W'(tag - 1), 3'd7, 7'd0};
      sfd_rmarker_skip <= (place == MARK_OWN);
    end
    @(posedge clk);
    sfd_commit <= 1'b0;
  endtask

  // Open-loop frame with the RMARKER and one STS segment, so the terms fall back to the residuals
  task automatic hold_drift_frame(longint word, logic [15:0] neg, logic [15:0] zero,
                                 int mark_place = MARK_PLAIN);
    cfg_sts_segs <= 2'd1;
    fit_watch = 1'b1;
    open_frame(word, 1'b1);
    start_accumulation();
    accumulate(ACC_SYMS);
    confirm(neg, zero);
    if (mark_place != MARK_PLAIN) begin
      commit_at_slip(mark_place);
    end else begin
      sfd_commit <= 1'b1;
      sfd_rmarker <= {rfe_dly_cyc + NVU_CYC_W'(40), 10'd0};
      sfd_rmarker_skip <= 1'b0;
      @(posedge clk);
      sfd_commit <= 1'b0;
    end
    repeat (4600) @(posedge clk);
    close_frame(1'b1);
    fit_watch = 1'b0;
    $fdisplay(trace_file, "result %0d %0d %0d %0d", dut.fit_used_q, $signed(dut.fit_ppm_end_q),
              $signed(cfo_ppm), $signed(dut.loop_ppm));
    check_drift(ppm_of(word), 1'b0, neg, zero, word);
    cfg_sts_segs <= 2'd0;
  endtask

  // Open-loop frame re-centred after some symbols. The restart comes gap cycles before the new
  // start or in its cycle (gap 0). With armed set, a first restart and start come together and
  // a second restart follows while that start's capture is still armed.
  task automatic restart_frame(longint word, int gap, bit armed, logic [15:0] neg,
                               logic [15:0] zero);
    logic [NVU_NCO_W-1:0] word_before;
    cfg_sts_segs <= 2'd1;
    fit_watch = 1'b1;
    open_frame(word, 1'b1);
    start_accumulation();
    accumulate(12);
    repeat (40) @(posedge clk);
    if (armed) begin
      sfd_restart <= 1'b1;
      sfd_acc_start <= 1'b1;
      sfd_acc_time <= {rfe_dly_cyc + NVU_CYC_W'(CAPTURE_LAG), 3'b000};
      @(posedge clk);
      sfd_restart <= 1'b0;
      sfd_acc_start <= 1'b0;
      repeat (30) @(posedge clk);
    end
    word_before = cfo_nco_word;
    sfd_restart <= 1'b1;
    if (gap == 0) begin
      sfd_acc_start <= 1'b1;
      sfd_acc_time <= {rfe_dly_cyc + NVU_CYC_W'(CAPTURE_LAG), 3'b000};
    end
    @(posedge clk);
    sfd_restart <= 1'b0;
    sfd_acc_start <= 1'b0;
    #1;
    if (cfo_res_valid !== 1'b0 || cfo_drift_valid !== 1'b0)
      fail("reports after a restart", "cleared", "valid");
    if (cfo_coarse_done !== 1'b1 || cfo_nco_word !== word_before)
      fail("NCO word after a restart", $sformatf("%0d", word_before), $sformatf("%0d", cfo_nco_word));
    if (gap == 0) begin
      repeat (CAPTURE_LAG - 2) @(posedge clk);
    end else begin
      repeat (gap - 1) @(posedge clk);
      start_accumulation();
    end
    accumulate(ACC_SYMS);
    confirm(neg, zero);
    sfd_commit <= 1'b1;
    sfd_rmarker <= {rfe_dly_cyc + NVU_CYC_W'(40), 10'd0};
    sfd_rmarker_skip <= 1'b0;
    @(posedge clk);
    sfd_commit <= 1'b0;
    repeat (4600) @(posedge clk);
    close_frame(1'b1);
    fit_watch = 1'b0;
    check_drift(ppm_of(word), 1'b0, neg, zero, word);
    cfg_sts_segs <= 2'd0;
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  // NCO_INIT stays within +-480 ppm (104,690 LSB), where slips come no closer than 260 cycles.
  longint words[$] = '{104690, -104690, 8724, -8724, 872, 0};

  task automatic hold_frame(longint word, int symbols, int after, logic [15:0] neg,
                            logic [15:0] zero);
    open_frame(word, 1'b1);
    start_accumulation();
    accumulate(symbols);
    confirm(neg, zero);
    repeat (after) @(posedge clk);
    close_frame(1'b1);
  endtask

  task automatic run_test();
    case (test_name)
      "hold_ppm": begin
        words.push_back($signed($urandom_range(209380)) - 104690);
        words.push_back($signed($urandom_range(209380)) - 104690);
        foreach (words[w]) begin
          hold_frame(words[w], w < 2 ? 90 : ACC_SYMS, 8000, 16'd0, 16'd0);
          if (words[w] > 4000 || words[w] < -4000) begin
            if (slips_seen == 0) fail("slips in the frame", "some", "none");
          end
        end
      end
      "slip_sat": begin
        int held;
        open_frame(104690, 1'b1);
        start_accumulation();
        held = 0;
        while (held < SAT_EXTRA) begin
          @(posedge clk);
          if (cfo_slip && model_count == CNT_MIN) held++;
        end
        close_frame(1'b1);

        // a new frame clears the count
        hold_frame(-8724, ACC_SYMS, 8000, 16'd0, 16'd0);
        if (slips_seen == 0) fail("slips after saturation", "some", "none");
      end
      "data_slips": begin
        // slips go on around the same middle after the accumulation
        longint words_data[$] = '{8724, -8724, -17448, 2181};
        words_data.push_back($signed($urandom_range(34896)) - 17448);
        foreach (words_data[w]) begin
          longint slips_before;
          open_frame(words_data[w], 1'b1);
          start_accumulation();
          accumulate(ACC_SYMS);
          confirm(16'd0, 16'd0);
          slips_before = slips_seen;
          repeat (20000) @(posedge clk);
          if (slips_seen == slips_before && words_data[w] != 2181)
            fail("slips after the accumulation", "some", "none");
          close_frame(1'b1);
        end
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
      "drift": begin
        // Open loop at 480 ppm, slips every 260 cycles, last symbol of element -1 or 0
        hold_drift_frame(104690, 16'h0002, 16'h0000);
        hold_drift_frame(-104690, 16'h0000, 16'h0002);
        hold_drift_frame(2181, 16'h0000, 16'h0000);

        // Closed loop on a preloaded offset, so slips fall inside the CIR and the STS
        fit_frame(303.1, 0.0, 56, 0.2, 300.0, 1'b1, 16'h0002);
        fit_frame(-297.4, 250.0, 56, 0.45, -300.0, 1'b1, 16'h0000);
        fit_frame(21.3, 250.0, 56, -1.0, 0.0, 1'b1, 16'h0002);
      end
      "marker": begin
        // The RMARKER on the first sample of a slip, and on the last lane before one. Open loop
        // at 480 ppm and closed loop near 300 ppm, both slip directions.
        hold_drift_frame(104690, 16'h0000, 16'h0000, MARK_OWN);
        hold_drift_frame(-104690, 16'h0002, 16'h0000, MARK_OWN);
        hold_drift_frame(104690, 16'h0000, 16'h0002, MARK_BEFORE);
        fit_frame(303.1, 0.0, 56, -1.0, 300.0, 1'b1, 16'h0002, 0, MARK_OWN);
        fit_frame(-297.4, 250.0, 56, -1.0, -300.0, 1'b1, 16'h0000, 0, MARK_OWN);
        fit_frame(302.6, 0.0, 56, -1.0, 300.0, 1'b1, 16'h0000, 0, MARK_BEFORE);
        if (mark_checks != 6 || mark_moved != 2)
          fail("captures checked and captures with a SKIP in the next cycle", "6 and 2",
               $sformatf("%0d and %0d", mark_checks, mark_moved));
        $display("marker: %0d captures checked, %0d with a SKIP in the next cycle", mark_checks,
                 mark_moved);
      end
      "long_tpl": begin
        // The template ends with symbol 64: marks on symbol 64 count in it, marks after it only
        // in the CIR mean
        hold_frame(17448, 64, 100, 16'h0002, 16'h0000);
        hold_frame(-17448, 64, 100, 16'h0000, 16'h0002);
        hold_frame(34896, 65, 100, 16'h0004, 16'h0002);
        hold_frame(-34896, 66, 100, 16'h0002, 16'h0008);
        hold_frame(104690, 90, 100, 16'h0006, 16'h0000);
      end
      "restart": begin
        restart_frame(104690, 37, 1'b0, 16'h0002, 16'h0000);
        restart_frame(-104690, 0, 1'b0, 16'h0000, 16'h0002);
        restart_frame(-52345, 150, 1'b1, 16'h0000, 16'h0000);
        restart_frame(8724, 5, 1'b0, 16'h0002, 16'h0000);

        // Closed loop: the word and loop stay, the fit starts again with the new template
        fit_frame(18.6, 0.0, 56, -1.0, 0.0, 1'b0, '0, 9);
        fit_frame(-26.1, 0.0, 56, 0.35, 0.0, 1'b0, '0, 20);
        if (restarts_seen != 7) fail("restarts seen", "7", $sformatf("%0d", restarts_seen));
        $display("restart: %0d live residual checks", live_checks);
      end
      "weights": begin
        // Bit 0 is the start after the last entered symbol, which never entered. The last
        // entered symbol of element -1 and 0, two marked symbols, and no marks.
        hold_frame(8724, ACC_SYMS, 100, 16'h0002, 16'h0000);
        hold_frame(-8724, ACC_SYMS, 100, 16'h0000, 16'h0002);
        hold_frame(17448, ACC_SYMS, 100, 16'h0004, 16'h0002);
        hold_frame(-17448, ACC_SYMS, 100, 16'h0000, 16'h0000);

        // At 480 ppm slips come every 260 cycles, so some of these frames slip inside the
        // last entered symbol
        for (int k = 0; k < 5; k++) begin
          hold_frame(k % 2 ? 104690 : -104690, ACC_SYMS - 3 + k, 100, 16'h0002, 16'h0000);
          if (sym_slips.size() > 1 && sym_slips[1]) slipped_last++;
        end
        if (slipped_last == 0) fail("frames with a slip inside the marked symbol", "some", "none");
      end
      "widths": begin
        int zero_widths;
        int full_widths;
        zero_widths = 0;
        full_widths = 0;

        // A constant residual, every entered symbol of element -1, and marks that leave few
        // weighted cycles, so the variance is zero, the count negative, or the box wide
        hold_frame(0, ACC_SYMS, 100, 16'h0000, 16'h0000);
        if (cfo_res_span == 8'd0) zero_widths++;
        hold_frame(104690, 8, 100, 16'h01FE, 16'h0000);
        if (cfo_res_span == 8'd0) zero_widths++;
        for (int k = 0; k < 8; k++) begin
          hold_frame(k % 2 ? 104690 : -104690, 12 + k, 100, 16'h0AAA << (k % 3), 16'h0000);
          $display("widths: pattern %0d gives %0d", k, cfo_res_span);
          if (cfo_res_span == 8'd0) zero_widths++;
          if (cfo_res_span == 8'd255) full_widths++;
        end

        // Six of thirteen entered symbols of element -1 leave one symbol of weight, and these
        // marks put the box beyond 255/128 sample
        hold_frame(104690, 13, 100, 16'h027A, 16'h0000);
        $display("widths: marks 027A give %0d, %0d before the limit", cfo_res_span,
                 weighted_width(16'h027A, 16'h0000, 1'b0));
        if (cfo_res_span == 8'd255 && weighted_width(16'h027A, 16'h0000, 1'b0) > 255) full_widths++;
        if (zero_widths != 3 || full_widths != 1)
          fail("zero and saturated widths", "3 and 1", $sformatf("%0d and %0d", zero_widths, full_widths));
        $display("widths: %0d zero, %0d saturated", zero_widths, full_widths);
      end
      "hysteresis": begin
        longint f_now;
        longint target;
        // +10 ppm until the first slip, then the loop word is walked to -0.3 ppm and
        // dithers by +-1.15 ppm, so R turns back towards the threshold it just left
        open_frame(word_of_ppm(10.0), 1'b0);
        repeat (4) projection(1'b0, 0);
        while (cfo_coarse_done !== 1'b1) @(posedge clk);
        sfd_acc_on <= 1'b0;
        fork
          begin
            start_accumulation();
            accumulate(400);
          end
          begin
            while (slips_seen == 0) projection(1'b1, 0);
            target = word_of_ppm(-0.3);
            for (int k = 0; k < 40; k++) begin
              f_now = longint'($signed(dut.loop_word_f));
              if (f_now - target > 400) projection(1'b1, angle_for(-500));
              else if (f_now - target < -400) projection(1'b1, angle_for(500));
              else projection(1'b1, angle_for(target - f_now));
            end
            for (int k = 0; k < 1600; k++)
              projection(1'b1, angle_for(k == 0 ? 250 : ((k % 2) ? -500 : 500)));
          end
        join
        confirm(16'd0, 16'd0);

        // The fit is ready up to 56 cycles after the mean, and the frame must not end before it
        repeat (64) @(posedge clk);
        close_frame(1'b0);
        if (margin_saves == 0)
          fail("cycles where the margin held a slip back", "some", "none");
        $display("hysteresis: %0d cycles held back by the margin, %0d slips, %0d pairs",
                 margin_saves, slips_seen, pairs);
      end
      default:
        fail("test name",
             "hold_ppm, slip_sat, data_slips, fit, drift, marker, weights, widths, hysteresis, restart or long_tpl",
             test_name);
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
    widths_all_checked();
    $display("%0d smear widths checked at their latency", widths_checked);

    $fclose(trace_file);
    if (failures != 0) $fatal(1, "failed");
    $display("TEST PASSED");
    $finish;
  end

endmodule
