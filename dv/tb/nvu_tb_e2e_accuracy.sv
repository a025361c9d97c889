// ============================================================================
// nvu_tb_e2e_accuracy.sv : directed accuracy tests for nvu_tb_e2e
// ============================================================================
// Included in the test class of nvu_tb_e2e after nvu_tb_e2e_data.sv.

`include "accuracy_tables.svh"

localparam real UNIT_PS         = 1.0e12 / (128.0 * 499.2e6);
localparam real SWEEP_PNR_DB    = 60.0;
localparam int  SWEEP_OFFSETS   = 5;
localparam int  SWEEP_FRACTIONS = 3;
localparam real SWEEP_BOUND_PS  = 5.0;
localparam real PPM_BOUND       = 0.1;
localparam real FIRST_PATH_PS   = 40.0;
localparam real BIAS_PS         = 20.0;
localparam int  ANGLE_EXCHANGES = 5;

// ============================================================================
// Shared steps
// ============================================================================
// RX_TS less the true first-path arrival at the tag's antenna 0, in units
function automatic real truth_error(int src, longint tx_rmarker, logic [39:0] rx_ts, int d);
  real truth;
  truth = arrival(src, tx_rmarker, 0) - real'(hw_rx[d]);
  return real'(signed_diff(longint'(rx_ts), longint'($floor(truth)))) - (truth - $floor(truth));
endfunction

// Path delay whose arrival at the tag's antenna 0 lies fraction past a sample
function automatic real delay_for_fraction(real fraction);
  real base;
  base = fraction - link_hw(ANCHOR) / 128.0;
  return 10.0 + base - $floor(base);
endfunction

// First SFD element other than +1 and its index
function automatic void preamble_end(output int index, output int element);
  index   = 0;
  element = 1;
  for (int j = 0; j < sfd_symbols(); j++)
    if (rx_sfd_table[2*j+:2] != NVU_TERN_POS) begin
      index   = j;
      element = (rx_sfd_table[2*j+:2] == NVU_TERN_NEG) ? -1 : 0;
      return;
    end
endfunction

// Preamble symbol, counted from 0, that starts the accumulation of a frame.
// ACC_COUNT is the coherent count, so the raw count adds back the weight that
// the preamble-end symbol lost.
function automatic int accumulation_start(rx_result_t r);
  int index;
  int element;
  int raw;
  preamble_end(index, element);
  raw = int'(r.acc_count[12:0]) + 1 - element;
  return psr + index + 1 - raw;
endfunction

// ============================================================================
// Configuration and frame steps
// ============================================================================
task automatic configure_both();
  for (int d = 0; d < 2; d++) configure(d);
endtask

task automatic traced_frame(string label, output rx_result_t r, output longint rmarker);
  trace_channel(label);
  one_frame(label, rx_limit(), r, rmarker);
  check_rx(TAG, ANCHOR, rmarker, r, label);
  count_accumulation(r);
  clear_events(TAG);
endtask

// ============================================================================
// Offset sweep at 60 dB PNR
// ============================================================================
// RX_TS carries whole units of 15.65 ps, so one frame cannot resolve 5 ps.
// The loops run over queues, because Verilator unrolls a loop of constant
// length and would copy the frame steps into every pass.
// Each point is the mean of dither frames whose true arrival steps through
// one unit, which makes the mean exact to a unit over dither.
task automatic test_sweep();
  real         offsets   [$];
  real         fractions [$];
  logic [31:0] tables    [$];
  real         mean      [2][SWEEP_FRACTIONS][SWEEP_OFFSETS];
  bit          complete  [2][SWEEP_FRACTIONS][SWEEP_OFFSETS];
  int          dither;
  int          only;

  // +fraction=N runs the fractional delay of index N alone
  if (!$value$plusargs("dither=%d", dither)) dither = 4;
  if (!$value$plusargs("fraction=%d", only)) only = -1;
  offsets   = '{0.0, -40.0, -20.0, 20.0, 40.0};
  fractions = '{0.1, 0.4, 0.7};
  tables    = '{EXAMPLE_SFD8, ACCURACY_SFD8_ZERO_FIRST};
  noise_sigma = pnr_sigma(SWEEP_PNR_DB, real'(TARGET_ACC));
  pick_shift();
  draw_antenna_delays();
  draw_channel(1, 0.0);
  for (int d = 0; d < 2; d++) check_time_base(d);

  for (int t = 0; t < tables.size(); t++) begin
    rx_sfd_table = tables[t];
    tx_sfd_table = tables[t];
    configure_both();
    for (int f = 0; f < fractions.size(); f++) begin
      if (only >= 0 && f != only) continue;
      for (int o = 0; o < offsets.size(); o++) begin
        real sum;
        sum = 0.0;
        complete[t][f][o] = 1'b1;
        for (int i = 0; i < dither; i++) begin
          rx_result_t r;
          longint     rmarker;
          string      label;
          real        error;
          label = $sformatf("sweep_t%0d_f%0d_o%0d_%0d", t, f, o, i);
          noise_sigma   = pnr_sigma(SWEEP_PNR_DB, acc_estimate(TARGET_ACC));
          offset_ppm    = offsets[o];
          path_delay[0] = delay_for_fraction(fractions[f] + real'(i) / (128.0 * real'(dither)));
          apply_channel(ANCHOR);
          apply_channel(TAG);
          traced_frame(label, r, rmarker);
          error = truth_error(ANCHOR, rmarker, r.rx_ts, TAG);
          complete[t][f][o] &= r.done;
          sum += error;
          trace($sformatf("#sweep %s table %08h fraction %.6f ppm %.3f done %0d acc %0d error %.3f",
                          label, rx_sfd_table, link_fraction(), link_ppm(ANCHOR), r.done,
                          r.acc_count[12:0], error));
        end
        mean[t][f][o] = sum / real'(dither);
      end
    end
  end

  // first-path error against its value at 0 ppm
  for (int t = 0; t < tables.size(); t++) begin
    for (int f = 0; f < fractions.size(); f++) begin
      if (only >= 0 && f != only) continue;
      for (int o = 1; o < offsets.size(); o++) begin
        real change;
        string what;
        what = $sformatf("table %08h, fraction %.1f, %.0f ppm: error within %.0f ps of 0 ppm",
                         tables[t], fractions[f], offsets[o], SWEEP_BOUND_PS);
        check_true({what, ", frames received"}, complete[t][f][o] && complete[t][f][0]);
        if (!(complete[t][f][o] && complete[t][f][0])) continue;
        change = (mean[t][f][o] - mean[t][f][0]) * UNIT_PS;
        check_true(what, change <= SWEEP_BOUND_PS && change >= -SWEEP_BOUND_PS,
                   $sformatf("%.1f ps (%.1f ps at 0 ppm, %.1f ps here)", change,
                             mean[t][f][0] * UNIT_PS, mean[t][f][o] * UNIT_PS));
        $display("sweep: table %08h fraction %.1f %5.0f ppm: error %7.1f ps, %6.1f ps from 0 ppm",
                 tables[t], fractions[f], offsets[o], mean[t][f][o] * UNIT_PS, change);
      end
    end
  end
  rx_sfd_table = EXAMPLE_SFD8;
  tx_sfd_table = EXAMPLE_SFD8;
endtask

// ============================================================================
// SFD at the slip threshold
// ============================================================================
// A calibration frame gives the symbol that starts the accumulation. Two
// frames then place the middle of the SFD where the drift since that start is
// half a sample (the centred threshold) and a whole sample (the whole-sample
// threshold), by the preamble length.
task automatic test_slip_edge();
  rx_result_t r;
  longint     rmarker;
  int         start_symbol;
  real        drift_per_symbol;
  real        targets [$];

  targets = '{0.5, 1.0};
  pick_shift();
  draw_antenna_delays();
  draw_channel(1, 0.0);
  drift_per_symbol = ((offset_ppm < 0.0) ? -offset_ppm : offset_ppm) * 1e-6 * real'(symbol());
  configure_both();
  dump_adc[TAG]  = 1'b1;
  adc_lines[TAG] = 1'b0;
  traced_frame("edge_calibration", r, rmarker);
  if (!r.done) return;
  start_symbol = accumulation_start(r);

  for (int k = 0; k < targets.size(); k++) begin
    string label;
    real   drift;
    int    start;
    label = $sformatf("edge_%.1f", targets[k]);
    psr = int'($floor(real'(start_symbol) + targets[k] / drift_per_symbol
                      - real'(sfd_symbols()) / 2.0 + 0.5));
    pick_shift();
    configure_both();
    trace($sformatf("#edge %s target %.3f psr %0d start %0d drift_per_symbol %.6f", label,
                    targets[k], psr, start_symbol, drift_per_symbol));
    traced_frame(label, r, rmarker);
    if (!r.done) continue;

    // the frame must have met its condition, or it tested nothing
    start = accumulation_start(r);
    drift = drift_per_symbol * (real'(psr) + real'(sfd_symbols()) / 2.0 - real'(start));
    check_true({label, ": SFD middle at the intended drift since the accumulation start"},
               drift - targets[k] <= 0.1 && targets[k] - drift <= 0.1,
               $sformatf("%.3f samples, start symbol %0d", drift, start));
    $display("%s: PSR %0d, drift %.3f samples at the middle of the SFD", label, psr, drift);
  end
  dump_adc[TAG]  = 1'b0;
  adc_lines[TAG] = 1'b1;
endtask

// ============================================================================
// Slip pairs over 4,096 symbols
// ============================================================================
// The offset tracker's slips go into the trace, where the post-check looks
// for slip pairs.
task automatic test_slip_pairs();
  rx_result_t r;
  longint     rmarker;

  pick_shift();
  draw_antenna_delays();
  draw_channel(1, 0.0);
  configure_both();
  dump_adc[TAG]  = 1'b1;
  adc_lines[TAG] = 1'b0;
  trace($sformatf("#pairs first_cycle %0d ppm %.6f", sys_cycle[TAG], link_ppm(ANCHOR)));
  traced_frame("pairs", r, rmarker);
  trace($sformatf("#pairs last_cycle %0d done %0d slips %0d", sys_cycle[TAG], r.done,
                  $signed(r.slips[15:0])));
  dump_adc[TAG]  = 1'b0;
  adc_lines[TAG] = 1'b1;
endtask

// ============================================================================
// Clock offset with a large channel phase at the STS tap
// ============================================================================
// At 0 ppm with NCO_INIT = 0 the NCO hardly turns, so the STS partial sums of
// chain 0 carry the phase of path 0 at antenna 0 as set here, while the
// preamble projections are referred to the template.
task automatic test_sts_phase();
  rx_result_t r;
  longint     rmarker;
  longint     ts_ready;
  real        turns [$];

  turns = '{0.45, -0.45, 0.5};
  if (!$value$plusargs("sts=%d", sts_segs)) sts_segs = 1;
  mode_name = data_mode();
  pick_shift();
  draw_antenna_delays();
  draw_channel(1, 0.0);
  draw_keys();
  for (int d = 0; d < 2; d++) configure_data(d);

  for (int k = 0; k < turns.size(); k++) begin
    string label;
    real   ppm_seen;
    label = $sformatf("sts_phase_%0d", k);
    apply_channel(ANCHOR);
    path_phase[0] = 6.283185307179586 * turns[k] - air[0].chan.antenna_phase[0];
    apply_channel(ANCHOR, 1'b1);
    trace_channel(label);
    start_rx(TAG);
    send_frame(ANCHOR, data_lead(), rmarker);
    trace($sformatf("#send %s %0d", label, rmarker));
    fork
      check_data_tx(ANCHOR, rmarker, label);
      collect_target(TAG, data_limit(), r, ts_ready);
    join
    check_rx(TAG, ANCHOR, rmarker, r, label);
    check_true({label, ": STS_VALID and no ATTACK"}, r.frame[NVU_RES_STS_VALID]
               && !r.frame[NVU_RES_ATTACK], $sformatf("RES_FRAME 0x%08h", r.frame));
    ppm_seen = real'($signed(r.cfo_ppm)) / 65536.0;
    check_true({label, $sformatf(": CFO_PPM within %.1f ppm of the true offset", PPM_BOUND)},
               r.done && ppm_seen - link_ppm(ANCHOR) <= PPM_BOUND
               && link_ppm(ANCHOR) - ppm_seen <= PPM_BOUND,
               $sformatf("%.4f ppm, true %.4f ppm, channel phase %.2f turn", ppm_seen,
                         link_ppm(ANCHOR), turns[k]));
    trace($sformatf("#sts_phase %s turns %.3f ppm %.6f cfo_ppm %.6f", label, turns[k],
                    link_ppm(ANCHOR), ppm_seen));
    clear_events(TAG);
  end
endtask

// ============================================================================
// Path at half a sample, antennas apart in delay
// ============================================================================
// Antenna 0 sees the path exactly half a sample past a tap, and the angle puts
// antenna 1 a few hundredths of a sample either side of it.
task automatic test_half_sample();
  rx_result_t r;
  longint     rmarker;
  real        angles [$];
  int         first;

  angles = '{20.0, -20.0, 60.0, -60.0};
  first  = peak_tap - 24;
  pick_shift();
  draw_antenna_delays();
  draw_channel(1, 0.0);
  configure_both();
  angle_fixed[ANCHOR] = 1'b1;

  for (int k = 0; k < angles.size(); k++) begin
    string  label;
    real    error;
    longint best;
    int     peak;
    label = $sformatf("half_%0d", k);
    link_angle[ANCHOR] = angles[k];
    path_delay[0] = delay_for_fraction(0.5);
    apply_channel(ANCHOR);
    traced_frame(label, r, rmarker);
    if (!r.done) continue;

    error = truth_error(ANCHOR, rmarker, r.rx_ts, TAG);
    check_true({label, $sformatf(": RX_TS within %.0f ps of the truth at antenna 0",
                                 FIRST_PATH_PS)},
               error * UNIT_PS <= FIRST_PATH_PS && -error * UNIT_PS <= FIRST_PATH_PS,
               $sformatf("%.1f ps at %.0f degrees", error * UNIT_PS, angles[k]));

    // peak of the combined magnitude of both chains over the first-path window
    trace_cirs(TAG, label, peak_tap + 9 - noise_first_tap(), noise_first_tap());
    best = -1;
    peak = first;
    for (int tap = first; tap < first + 32; tap++) begin
      longint sum;
      sum = 0;
      for (int c = 0; c < NVU_CHAINS; c++) begin
        longint a;
        longint b;
        a = (cir_i[c][tap] < 0) ? -longint'(cir_i[c][tap]) : longint'(cir_i[c][tap]);
        b = (cir_q[c][tap] < 0) ? -longint'(cir_q[c][tap]) : longint'(cir_q[c][tap]);
        sum += (a > b) ? a + b / 2 : b + a / 2;
      end
      if (sum > best) begin
        best = sum;
        peak = tap;
      end
    end
    check_true({label, ": first path not past the peak of the combined magnitude"},
               int'(r.fp_index[15:7]) <= peak,
               $sformatf("FP_INDEX %0d (tap %0d), peak tap %0d", r.fp_index[15:0],
                         r.fp_index[15:7], peak));
    trace($sformatf("#half %s angle %.1f error %.3f fp_index %0d peak %0d", label, angles[k],
                    error, r.fp_index[15:0], peak));
  end
  angle_fixed[ANCHOR] = 1'b0;
endtask

// ============================================================================
// Two-way ranging at several angles of arrival
// ============================================================================
// One poll and reply with the tag firmware as responder. Errors are in units:
// each RX_TS against the truth at the receiver's antenna 0, and the round
// trip against twice the flight time.
task automatic angle_exchange(string label, output bit ok, output real poll_error,
                              output real reply_error, output real trip_error);
  rx_result_t reply_rx;
  longint     poll_rmarker;
  longint     reply_dx;
  longint     reply_units;
  bit         responded;
  bit         responder_done;
  int         planned;
  longint     t1;
  longint     t2;
  longint     t3;
  longint     t4;
  longint     round_trip;
  real        flight [2];

  ok          = 1'b0;
  poll_error  = 0.0;
  reply_error = 0.0;
  trip_error  = 0.0;
  responder_done = 1'b0;
  clear_events(ANCHOR);
  device[1].fw.clear_events();
  planned = device[1].fw.replies_planned;
  reply_units = 128 * shr_samples() + 1024 * 2500 + 128 * $urandom_range(4000);

  start_rx(TAG);
  send_frame(ANCHOR, frame_lead(), poll_rmarker);
  trace($sformatf("#send %s %0d", label, poll_rmarker));
  fork
    begin
      check_tx(ANCHOR, poll_rmarker);
      start_rx(ANCHOR);
      collect_rx(ANCHOR, int'(reply_units / 1024) + rx_limit(), reply_rx);
    end
    begin
      device[1].fw.respond(reply_units, rx_limit() + int'(reply_units / 1024), responded);
      responder_done = 1'b1;
    end
    begin
      wait (device[1].fw.replies_planned > planned || responder_done);
      if (device[1].fw.replies_planned > planned)
        set_frame_reference(TAG, longint'(device[1].fw.reply_dx_time));
    end
  join
  check_true({label, ": responder completed the exchange"}, responded);
  if (!responded) return;

  reply_dx = longint'(device[1].fw.reply_dx_time);
  check_eq({label, ": reply TX_TS = DX_TIME + TX antenna delay"}, wrap(reply_dx + ant_tx[TAG]),
           longint'(device[1].fw.reply_tx_ts));
  check_rx(ANCHOR, TAG, reply_dx, reply_rx, {label, " reply"});
  if (!reply_rx.done) return;

  t1 = wrap(poll_rmarker + ant_tx[ANCHOR]);
  t2 = longint'(device[1].fw.reply_rx_ts);
  t3 = longint'(device[1].fw.reply_tx_ts);
  t4 = longint'(reply_rx.rx_ts);
  round_trip = signed_diff(t4, t1) - signed_diff(t3, t2);
  flight[0] = time_diff(arrival(ANCHOR, poll_rmarker, 0), poll_rmarker)
              + real'(signed_diff(now_units(ANCHOR), now_units(TAG))) - link_hw(ANCHOR);
  flight[1] = time_diff(arrival(TAG, reply_dx, 0), reply_dx)
              + real'(signed_diff(now_units(TAG), now_units(ANCHOR))) - link_hw(TAG);
  poll_error  = truth_error(ANCHOR, poll_rmarker, 40'(t2), TAG);
  reply_error = truth_error(TAG, reply_dx, reply_rx.rx_ts, ANCHOR);
  trip_error  = real'(round_trip) - flight[0] - flight[1];
  check_true({label, ": poll RX_TS within one sample of the truth at antenna 0"},
             poll_error <= 128.0 && poll_error >= -128.0, $sformatf("%.1f units", poll_error));
  trace($sformatf("#twr t1 %0d t2 %0d t3 %0d t4 %0d round %0d expected %.3f flight %.3f", t1, t2,
                  t3, t4, round_trip, flight[0] + flight[1], flight[0]));
  ok = 1'b1;
endtask

task automatic test_twr_angle();
  real tag_angles    [$];
  real anchor_angles [$];
  real poll_error    [ANGLE_EXCHANGES];
  real reply_error   [ANGLE_EXCHANGES];
  real trip_error    [ANGLE_EXCHANGES];
  bit  ok            [ANGLE_EXCHANGES];

  tag_angles    = '{0.0, 60.0, -60.0, 30.0, -45.0};
  anchor_angles = '{0.0, 60.0, -60.0, -45.0, 30.0};
  pick_shift();
  draw_antenna_delays();
  draw_channel(1, 0.0);
  for (int d = 0; d < 2; d++) check_time_base(d);
  configure_both();
  angle_fixed[ANCHOR] = 1'b1;
  angle_fixed[TAG]    = 1'b1;

  for (int k = 0; k < tag_angles.size(); k++) begin
    string label;
    label = $sformatf("angle_%0d", k);
    link_angle[ANCHOR] = tag_angles[k];
    link_angle[TAG]    = anchor_angles[k];
    apply_channel(ANCHOR);
    apply_channel(TAG);
    trace_channel(label);
    angle_exchange(label, ok[k], poll_error[k], reply_error[k], trip_error[k]);
    trace($sformatf("#angle %s tag %.1f anchor %.1f ok %0d poll %.3f reply %.3f trip %.3f",
                    label, tag_angles[k], anchor_angles[k], ok[k], poll_error[k],
                    reply_error[k], trip_error[k]));
  end

  // angle dependence against broadside, where both antennas see the same delay
  check_true("broadside exchange completed", ok[0]);
  for (int k = 1; k < tag_angles.size(); k++) begin
    real poll_change;
    real reply_change;
    real trip_change;
    string what;
    what = $sformatf("tag %.0f, anchor %.0f degrees", tag_angles[k], anchor_angles[k]);
    if (!(ok[k] && ok[0])) continue;
    poll_change  = (poll_error[k] - poll_error[0]) * UNIT_PS;
    reply_change = (reply_error[k] - reply_error[0]) * UNIT_PS;
    trip_change  = (trip_error[k] - trip_error[0]) * UNIT_PS;
    check_true({what, $sformatf(": poll RX_TS within %.0f ps of broadside", BIAS_PS)},
               poll_change <= BIAS_PS && poll_change >= -BIAS_PS,
               $sformatf("%.1f ps", poll_change));
    check_true({what, $sformatf(": reply RX_TS within %.0f ps of broadside", BIAS_PS)},
               reply_change <= BIAS_PS && reply_change >= -BIAS_PS,
               $sformatf("%.1f ps", reply_change));
    check_true({what, $sformatf(": round trip within %.0f ps of broadside", 2.0 * BIAS_PS)},
               trip_change <= 2.0 * BIAS_PS && trip_change >= -2.0 * BIAS_PS,
               $sformatf("%.1f ps", trip_change));
    $display("twr_angle: %s: poll %.1f ps, reply %.1f ps, round trip %.1f ps from broadside",
             what, poll_change, reply_change, trip_change);
  end
  angle_fixed[ANCHOR] = 1'b0;
  angle_fixed[TAG]    = 1'b0;
endtask

// ============================================================================
// Clean preamble without SFD under the soft SFD rule
// ============================================================================
// The anchor sends every SFD symbol as a preamble symbol, so the tag sees a
// preamble of PSR + S symbols at the target PNR and noise after it. The soft
// rule must commit nothing: the frame ends at the SFD timeout without SFD or
// SFD_FAIL, and a commit that a wrong last symbol cancels would show as
// SFD_FAIL.
localparam logic [31:0] SOFT_SFD_CFG = 32'h6000_0040;

task automatic test_sfd_clean();
  rx_result_t  r;
  longint      rmarker;
  logic [31:0] clean;

  amplitude   = TARGET_AMPLITUDE;
  acq_cfar    = TARGET_CFAR;
  noise_sigma = pnr_sigma(TARGET_PNR_DB, real'(TARGET_ACC));
  pick_shift();
  draw_antenna_delays();
  draw_channel(1, 0.0);
  for (int d = 0; d < 2; d++) check_time_base(d);
  clean = '0;
  for (int j = 0; j < sfd_symbols(); j++) clean[2*j+:2] = NVU_TERN_POS;

  configure(ANCHOR);
  configure(TAG, 0, 0, frame_cycles(), 0);
  wr(TAG, NVU_REG_SFD_CFG, SOFT_SFD_CFG);
  set_tx_table(clean);
  trace_channel("sfd_clean");
  one_frame("sfd_clean", rx_limit(), r, rmarker);
  check_true("clean preamble detected", r.events[NVU_EVT_DETECT] != 0,
             $sformatf("events 0x%0h", r.events));
  check_true("clean preamble under the soft rule: SFD timeout, no SFD, no SFD_FAIL",
             !r.done && r.events[NVU_EVT_SFDTO] && !r.events[NVU_EVT_SFD]
             && !r.events[NVU_EVT_SFD_FAIL], $sformatf("events 0x%0h", r.events));
  $display("sfd_clean: %0d preamble symbols at %.1f dB PNR, events 0x%0h", psr + sfd_symbols(),
           TARGET_PNR_DB, r.events);
  set_tx_table(rx_sfd_table);
endtask

// ============================================================================
// SFD symbols in a noise burst, soft against mismatch rule
// ============================================================================
// The preamble runs at 40 dB accumulated-CIR PNR, and a noise burst raises
// the noise over the SFD symbols by +burstdb=N dB (14 by default, about 9 dB
// per symbol), where the SFD model loses about one frame in sixteen under
// the mismatch rule with ERRS = 2 and none in 400 under the soft rule. A
// burst of 17 dB clips the ADC. +sfdcfg=N sets SFD_CFG, the soft setting by
// default.
localparam real BURST_PNR_DB = 40.0;

task automatic sfd_noise(longint rmarker, real sigma);
  longint start_sample;
  longint stop_sample;
  start_sample = longint'($floor(arrival(ANCHOR, rmarker - 128 * longint'(sfd_symbols() * symbol()),
                                         0) / 128.0)) - 8 * rx_offset[TAG];
  stop_sample = longint'($floor(arrival(ANCHOR, rmarker + 128 * longint'(symbol()), 0) / 128.0))
                - 8 * rx_offset[TAG];
  air[0].chan.set_noise_step(start_sample, sigma);
  while (8 * (air[0].chan.cycle + 1) < stop_sample) @(posedge clk);
  air[0].chan.set_noise_step(-1, 0.0);
endtask

task automatic test_sfd_burst();
  rx_result_t  r;
  longint      rmarker;
  int          frames;
  int          received;
  logic [31:0] sfd_cfg;
  real         burst;
  real         gain_db;

  if (!$value$plusargs("frames=%d", frames)) frames = 8;
  if (!$value$plusargs("burstdb=%f", gain_db)) gain_db = 14.0;
  if (!$value$plusargs("sfdcfg=%h", sfd_cfg)) sfd_cfg = SOFT_SFD_CFG;
  amplitude = TARGET_AMPLITUDE;
  acq_cfar  = TARGET_CFAR;
  pick_shift();
  draw_antenna_delays();
  for (int d = 0; d < 2; d++) check_time_base(d);
  received = 0;
  for (int k = 0; k < frames; k++) begin
    string label;
    label = $sformatf("burst%0d", k);
    noise_sigma = pnr_sigma(BURST_PNR_DB, real'(TARGET_ACC));
    burst = noise_sigma * (10.0 ** (gain_db / 20.0));
    draw_channel(1, 0.0);
    configure(ANCHOR);
    configure(TAG);
    wr(TAG, NVU_REG_SFD_CFG, sfd_cfg);
    trace_channel(label);
    start_rx(TAG);
    send_frame(ANCHOR, frame_lead(), rmarker);
    trace($sformatf("#send %s %0d", label, rmarker));
    trace($sformatf("#burst %s sigma %.6f burst %.6f sfd_cfg %08h", label, noise_sigma, burst,
                    sfd_cfg));
    fork
      check_tx(ANCHOR, rmarker);
      collect_rx(TAG, rx_limit(), r);
      sfd_noise(rmarker, burst);
    join
    check_rx(TAG, ANCHOR, rmarker, r, label);
    received += r.done;
    $display("%s: %s, events 0x%0h, offset %.3f ppm", label, r.done ? "received" : "lost",
             r.events, link_ppm(ANCHOR));
    if (!r.done) begin
      wr(TAG, NVU_REG_CTRL, 32'(1 << NVU_CTRL_ABORT));
      repeat (20) @(posedge clk);
    end
    clear_events(TAG);
    clear_events(ANCHOR);
  end
  $display("sfd_burst: %0d of %0d frames received with SFD_CFG %08h", received, frames, sfd_cfg);
endtask
