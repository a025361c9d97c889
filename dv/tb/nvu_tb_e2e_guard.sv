// ============================================================================
// nvu_tb_e2e_guard.sv : false detections, SFD guard and timestamp truth tests
// ============================================================================

// ============================================================================
// Shared steps
// ============================================================================
int guard_received = 0;
int guard_failed   = 0;

// A frame that is not received must end as a failed reception with its
// failed set. A received frame gets every check of check_rx, or with
// light set only the timestamp checks, for a frame whose loop is held off
// the true offset.
task automatic check_guarded(int d, int src, longint tx_rmarker, rx_result_t r, string label,
                             bit light = 1'b0);
  if (!r.done) begin
    check_true({label, ": a frame not received ends as a failed reception"},
               (r.events & EVT_RX_FAIL) != 0 && r.frame[NVU_RES_FAILED]
               && !r.frame[NVU_RES_TS_VALID],
               $sformatf("events 0x%0h, RES_FRAME 0x%08h", r.events, r.frame));
    trace($sformatf("#rx %s device %0d src %0d done 0 events %0d failed 1", label, d, src,
                    r.events));
    $display("%s: not received, events 0x%0h", label, r.events);
    guard_failed++;
    return;
  end
  guard_received++;
  if (light) check_rx_truth(d, src, tx_rmarker, r, label);
  else check_rx(d, src, tx_rmarker, r, label);
endtask

// RX_TS against the true first path at antenna 0, and the sequencer formula
task automatic check_rx_truth(int d, int src, longint tx_rmarker, rx_result_t r, string label);
  real    expected_ts;
  real    error;
  longint exact;
  longint residual;

  check_true({label, ": RES_FRAME of a good RX"},
             !r.frame[NVU_RES_IS_TX] && r.frame[NVU_RES_TS_VALID] && !r.frame[NVU_RES_FAILED],
             $sformatf("0x%08h", r.frame));
  exact = wrap(longint'(r.rmarker) + longint'(r.fp_index[15:0]) - 128 * peak_tap - ant_rx[d]);
  residual = signed_diff(longint'(r.rx_ts), exact);
  check_true({label, ": RX_TS = RMARKER + FP_INDEX - 128 PEAK_TAP + residuals - RX antenna delay"},
             residual > -256 && residual < 256,
             $sformatf("RX_TS %0d, formula without residuals %0d", r.rx_ts, exact));
  expected_ts = arrival(src, tx_rmarker, 0) - real'(ant_rx[d]);
  error = -time_diff(expected_ts, longint'(r.rx_ts));
  check_count++;
  if (error < -ts_tolerance || error > ts_tolerance)
    fail({label, ": RX_TS against the true first path at the antenna"},
         $sformatf("%.1f within %.0f units", expected_ts, ts_tolerance),
         $sformatf("%0d, error %.1f units", r.rx_ts, error));
  trace($sformatf("#rx %s device %0d src %0d done 1 tx_rmarker %0d rx_ts %0d rmarker %0d fp_index %0d fp_amp %0d peak_amp %0d noise %0d acc %0d skipped %0d first %.3f strongest %.3f error %.2f delay0 %.9g delay_strong %.9g ant_rx %0d peak_tap %0d tx_offset %0d rx_offset %0d hw %.1f ppm %.6f pdoa %0d cfo_ppm %0d cfo_nco %0d slips %0d residual %0d tx_shift %0d rx_shift %0d",
                  label, d, src, tx_rmarker, r.rx_ts, r.rmarker, r.fp_index[15:0], r.fp_amp,
                  r.peak_amp, r.noise, r.acc_count[12:0], r.acc_count[28:16],
                  arrival(src, tx_rmarker, 0), arrival(src, tx_rmarker, strongest_path()), error,
                  path_delay[0], path_delay[strongest_path()], ant_rx[d], peak_tap, tx_offset[src],
                  rx_offset[d], link_hw(src), link_ppm(src), $signed(r.pdoa[15:0]),
                  $signed(r.cfo_ppm), $signed(r.cfo_nco[23:0]), $signed(r.slips[15:0]),
                  residual, time_shift[src], time_shift[d]));
  $display("%s: RX_TS error %.1f units against the true first path", label, error);
endtask

// Target amplitude and CFAR with the noise of +pnr=N dB accumulated-CIR PNR,
// or the bench's default channel without it
function automatic void guard_pnr();
  real pnr;
  if (!$value$plusargs("pnr=%f", pnr)) return;
  amplitude   = TARGET_AMPLITUDE;
  acq_cfar    = TARGET_CFAR;
  noise_sigma = pnr_sigma(pnr, real'(TARGET_ACC));
endfunction

// SFD timeout that ends a frame tracked past its SFD
function automatic int guard_sfdto();
  return frame_cycles() + 2000;
endfunction

// Abort a reception that is still running and clear both event sets
task automatic settle_reception(bit done);
  if (!done) begin
    wr(TAG, NVU_REG_CTRL, 32'(1 << NVU_CTRL_ABORT));
    repeat (20) @(posedge clk);
  end
  clear_events(TAG);
  clear_events(ANCHOR);
endtask

// Channel sample of the anchor's first preamble pulse-port sample
function automatic longint first_preamble_sample(longint rmarker);
  return to_bench(ANCHOR, rmarker) / 128 - shr_samples() - 8 * tx_offset[ANCHOR];
endfunction

// ============================================================================
// Noise detection ahead of the real preamble
// ============================================================================
// A copy of the code over three combining rounds ends k slots before the
// real preamble starts, so acquisition detects it and the real path then
// lies k slots after the coarse peak, as after a noise detection just
// before the preamble. Each frame must be received within the one-sample
// bound or fail, never be received late. +first=N, +last=N and +step=N
// choose k.
task automatic test_decoy();
  rx_result_t r;
  longint     rmarker;
  int         first_slot;
  int         last_slot;
  int         step;
  int         decoy_symbols;
  int         decoy_cycles;
  int         sfdto;
  int         fto;

  if (!$value$plusargs("first=%d", first_slot)) first_slot = 1;
  if (!$value$plusargs("last=%d", last_slot)) last_slot = 16;
  if (!$value$plusargs("step=%d", step)) step = 1;
  decoy_symbols = 3 * acq_m;
  decoy_cycles  = (decoy_symbols * symbol() + 16 * spread()) / 8 + 8;
  sfdto = int'((longint'(decoy_symbols + psr + sfd_symbols()) * symbol()) / 8) + 3000;
  fto   = frame_lead() + decoy_cycles + sfdto + 3000;

  pick_shift();
  draw_antenna_delays();
  draw_channel(1, 0.0);
  for (int d = 0; d < 2; d++) check_time_base(d);
  configure(ANCHOR);
  configure(TAG, 0, 0, sfdto, fto);
  trace_channel("decoy");

  for (int k = first_slot; k <= last_slot; k += step) begin
    string  label;
    longint start;
    label = $sformatf("decoy%0d", k);
    start_rx(TAG);
    send_frame(ANCHOR, frame_lead() + decoy_cycles, rmarker);
    start = first_preamble_sample(rmarker) - longint'(decoy_symbols * symbol())
            - longint'(k * spread());
    air[0].chan.set_preamble(code_words, lc(), spread(), decoy_symbols, '0, 0, start);
    trace($sformatf("#send %s %0d decoy %0d slots %0d", label, rmarker, start, k));
    fork
      check_tx(ANCHOR, rmarker);
      collect_rx(TAG, fto + 2000, r);
    join
    air[0].chan.stop_preamble();
    check_guarded(TAG, ANCHOR, rmarker, r, label);
    settle_reception(r.done);
  end
  $display("decoy: %0d received, %0d failed", guard_received, guard_failed);
endtask

// ============================================================================
// False detection across the preamble timeout
// ============================================================================
// Only the copy of the code is sent, with nothing after it, so a detection
// can only be false. PTO expires between two rounds before and several
// symbols after the detection, with SFDTO and FTO off. Every reception must
// fail, and by the preamble timeout plus the longest detection check, which
// cannot outlast the template of NVU_SFD_TPL_MAX = 64 symbols.
task automatic test_decoy_timeout();
  rx_result_t r;
  int         decoy_symbols;
  int         lead_cycles;
  int         offsets [7] = '{-8, -4, -2, 0, 2, 4, 6};

  decoy_symbols = 3 * acq_m;
  lead_cycles   = 48 + 2 * acq_m * symbol() / 8;
  pick_shift();
  draw_antenna_delays();
  draw_channel(1, 0.0);
  for (int d = 0; d < 2; d++) check_time_base(d);
  configure(ANCHOR);
  trace_channel("decoy_timeout");

  foreach (offsets[k]) begin
    string  label;
    longint start;
    longint armed;
    longint ended;
    longint bound;
    int     pto;
    bit     seen;
    label = $sformatf("pto%0d", offsets[k]);
    pto = lead_cycles + ((2 * acq_m + offsets[k]) * symbol()) / 8 + 160;
    configure(TAG, 0, pto, 0, 0);
    start_rx(TAG);
    armed = longint'(abs_cycle);
    start = 8 * (chan_cycle(ANCHOR) + longint'(lead_cycles));
    air[0].chan.set_preamble(code_words, lc(), spread(), decoy_symbols, '0, 0, start);
    trace($sformatf("#decoy %s pto %0d start %0d", label, pto, start));
    bound = longint'(pto) + longint'((coarse_symbols() + 3 + 64 + sfd_symbols()) * symbol() / 8)
            + 400;
    wait_events(TAG, EVT_RX_FAIL | (1 << NVU_EVT_RX_DONE), int'(bound), seen);
    ended = longint'(abs_cycle);
    air[0].chan.stop_preamble();
    repeat (40) @(posedge clk);
    poll_events(TAG);
    r.events = events_of(TAG);
    rd(TAG, NVU_REG_RES_FRAME, r.frame);
    check_true({label, ": false detection across PTO ends as a failed reception in time"},
               seen && (r.events & EVT_RX_FAIL) != 0 && !r.events[NVU_EVT_RX_DONE]
               && r.frame[NVU_RES_FAILED],
               $sformatf("events 0x%0h, RES_FRAME 0x%08h, %0d cycles after the start, bound %0d",
                         r.events, r.frame, ended - armed, bound));
    $display("%s: PTO %0d, events 0x%0h, ended %0d cycles after the start", label, pto,
             r.events, ended - armed);
    trace($sformatf("#rx %s device %0d src %0d done 0 events %0d failed 1", label, TAG, ANCHOR,
                    r.events));
    r.done = 1'b0;
    settle_reception(r.done);
  end
endtask

// ============================================================================
// Preamble that never comes, then a frame
// ============================================================================
task automatic test_pto_next();
  rx_result_t  r;
  longint      rmarker;
  longint      armed;
  int          pto;
  bit          seen;
  logic [31:0] frame;

  pick_shift();
  draw_antenna_delays();
  draw_channel(1, 0.0);
  for (int d = 0; d < 2; d++) check_time_base(d);
  pto = frame_lead() + 4 * acq_m * symbol() / 8 + 400;
  configure(ANCHOR);
  configure(TAG, 0, pto, 0, 0);
  trace_channel("pto_next");

  start_rx(TAG);
  armed = longint'(abs_cycle);
  wait_events(TAG, EVT_RX_FAIL | (1 << NVU_EVT_DETECT), pto + 200, seen);
  repeat (40) @(posedge clk);
  poll_events(TAG);
  rd(TAG, NVU_REG_RES_FRAME, frame);
  check_true("no preamble: PTO within its count, failed set, no detection",
             seen && events_of(TAG)[NVU_EVT_PTO] && !events_of(TAG)[NVU_EVT_DETECT]
             && frame[NVU_RES_FAILED] && !frame[NVU_RES_TS_VALID],
             $sformatf("events 0x%0h, RES_FRAME 0x%08h, %0d cycles after the start",
                       events_of(TAG), frame, longint'(abs_cycle) - armed));
  trace($sformatf("#rx silent device %0d src %0d done 0 events %0d failed 1", TAG, ANCHOR,
                  events_of(TAG)));
  clear_events(TAG);

  one_frame("after_pto", rx_limit(), r, rmarker);
  check_rx(TAG, ANCHOR, rmarker, r, "after_pto");
endtask

// ============================================================================
// SFD confirm guard
// ============================================================================
// Symbol values of the ideal SFD after the preamble, with +1 before it and
// silence after it
function automatic int sfd_value(logic [31:0] table_words, int j);
  if (j < 0) return 1;
  if (j >= sfd_symbols()) return 0;
  case (table_words[2*j+:2])
    NVU_TERN_POS: return 1;
    NVU_TERN_NEG: return -1;
    default:      return 0;
  endcase
endfunction

function automatic logic [1:0] tern(int value);
  return (value > 0) ? NVU_TERN_POS : ((value < 0) ? NVU_TERN_NEG : NVU_TERN_ZERO);
endfunction

// The TX table with one symbol changed that favours a commit shift symbols
// off (-1 early, +1 late) under the soft rule: the largest gain of the
// correlation of the first S-1 table elements at that alignment over the
// true one, with the last element's confirm also met there.
function automatic logic [31:0] pushed_table(logic [31:0] rx_table, int shift);
  logic [31:0] best_table;
  int          best_score;
  best_table = rx_table;
  best_score = -1000;
  for (int j = 0; j < sfd_symbols(); j++)
    for (int v = -1; v <= 1; v++) begin
      logic [31:0] candidate;
      int          score;
      int          last;
      if (v == sfd_value(rx_table, j)) continue;
      candidate = rx_table;
      candidate[2*j+:2] = tern(v);
      score = 0;
      for (int i = 0; i < sfd_symbols() - 1; i++)
        score += sfd_value(rx_table, i)
                 * (sfd_value(candidate, i + shift) - sfd_value(candidate, i));
      last = sfd_value(rx_table, sfd_symbols() - 1);
      if (sfd_value(candidate, sfd_symbols() - 1 + shift) == last) score += sfd_symbols();
      if (score > best_score) begin
        best_score = score;
        best_table = candidate;
      end
    end
  return best_table;
endfunction

// One frame under the soft rule; a genuine frame must be received, a pushed
// one received with the true RX_TS or failed
task automatic guard_frame(string label, logic [31:0] rx_table, logic [31:0] tx_table,
                           bit genuine);
  rx_result_t r;
  longint     rmarker;

  rx_sfd_table = rx_table;
  tx_sfd_table = tx_table;
  configure(ANCHOR);
  configure(TAG, 0, 0, guard_sfdto());
  wr(TAG, NVU_REG_SFD_CFG, SFD_RULE_SOFT);
  trace($sformatf("#sfdcase %s cfg %08h rx %08h tx %08h expect %s", label, SFD_RULE_SOFT,
                  rx_table, tx_table, genuine ? "confirm" : "either"));
  start_rx(TAG);
  send_frame(ANCHOR, frame_lead(), rmarker);
  trace($sformatf("#send %s %0d", label, rmarker));
  fork
    sent_frame(label, tx_table);
    collect_rx(TAG, rx_limit(), r);
  join
  if (genuine) check_rx(TAG, ANCHOR, rmarker, r, label);
  else check_guarded(TAG, ANCHOR, rmarker, r, label);
  $display("%s: RX table %08h, TX table %08h, events 0x%0h", label, rx_table, tx_table,
           r.events);
  settle_reception(r.done);
endtask

// Genuine frames on the table of +sfdtable=H, then frames whose SFD has one
// symbol changed to push the commit one symbol early, and as many late, at
// the noise of +pnr=N. +frames=N sets the count of each kind.
task automatic test_sfd_guard();
  logic [31:0] table_words;
  logic [31:0] kept;
  int          frames;

  kept = rx_sfd_table;
  if (!$value$plusargs("sfdtable=%h", table_words)) table_words = rx_sfd_table;
  if (!$value$plusargs("frames=%d", frames)) frames = 2;
  pick_shift();
  draw_antenna_delays();
  draw_channel(1, 0.0);
  for (int d = 0; d < 2; d++) check_time_base(d);
  trace_channel("sfd_guard");
  for (int k = 0; k < frames; k++)
    guard_frame($sformatf("genuine%0d", k), table_words, table_words, 1'b1);

  guard_pnr();
  pick_shift();
  draw_channel(1, 0.0);
  trace_channel("sfd_pushed");
  for (int k = 0; k < frames; k++) begin
    guard_frame($sformatf("early%0d", k), table_words, pushed_table(table_words, -1), 1'b0);
    guard_frame($sformatf("late%0d", k), table_words, pushed_table(table_words, 1), 1'b0);
  end
  rx_sfd_table = kept;
  tx_sfd_table = kept;
endtask

// ============================================================================
// Template half a turn from the SFD
// ============================================================================
// CFO_CFG.HOLD keeps the NCO on NCO_INIT, set off the true offset by a rate
// that turns the carrier by about half a turn between the middle of the
// template and the SFD, so the SFD symbols arrive inverted against the
// template. Each frame, one per turn fraction of +turns=N steps from 0.3 to
// 0.7, must fail by SFD_FAIL or SFDTO or be received with RX_TS within one
// sample.
task automatic test_sfd_halfturn();
  rx_result_t r;
  longint     rmarker;
  int         steps;
  int         kept_hold;
  real        span;

  if (!$value$plusargs("turns=%d", steps)) steps = 5;
  kept_hold = cfo_hold;
  cfo_hold = 1;
  guard_pnr();
  pick_shift();
  draw_antenna_delays();
  draw_channel(1, 0.0);
  for (int d = 0; d < 2; d++) check_time_base(d);
  configure(ANCHOR);
  trace_channel("halfturn");
  // Template middle to the last SFD symbol, in samples
  span = real'(symbol()) * (real'(psr - 2 * acq_m - coarse_symbols()) / 2.0
                            + real'(sfd_symbols()));

  for (int k = 0; k < steps; k++) begin
    string label;
    real   turns;
    real   ppm;
    int    nco_init;
    turns    = 0.3 + 0.4 * real'(k) / real'((steps > 1) ? steps - 1 : 1);
    ppm      = offset_ppm + turns / (span * carrier) * 1e6;
    nco_init = nco_word(ppm);
    label    = $sformatf("halfturn%0d", k);
    configure(TAG, 0, 0, guard_sfdto(), 0, nco_init);
    wr(TAG, NVU_REG_SFD_CFG, SFD_RULE_SOFT);
    wr(TAG, NVU_REG_CTRL, 32'(1 << NVU_CTRL_COMMIT));
    trace($sformatf("#halfturn %s turns %.3f nco_ppm %.3f true_ppm %.3f", label, turns, ppm,
                    offset_ppm));
    one_frame(label, rx_limit(), r, rmarker);
    check_guarded(TAG, ANCHOR, rmarker, r, label, 1'b1);
    settle_reception(r.done);
  end
  cfo_hold = kept_hold;
endtask

// ============================================================================
// RX and STS timestamps against the truth
// ============================================================================
// Both timestamps of a received frame against the true first path at
// antenna 0, within the tolerance of RX_TS (one sample unless +tol=N)
function automatic void check_ts_truth(data_result_t r, longint tx_rmarker, string label);
  real expected_ts;
  real rx_error;
  real sts_error;

  if (!r.done || r.events[NVU_EVT_DROPPED]) return;
  expected_ts = arrival(ANCHOR, tx_rmarker, 0) - real'(ant_rx[TAG]);
  rx_error  = -time_diff(expected_ts, longint'(r.rx_ts));
  sts_error = -time_diff(expected_ts, longint'(r.sts_ts));
  check_true({label, ": RX_TS against the true first path at antenna 0"},
             rx_error >= -ts_tolerance && rx_error <= ts_tolerance,
             $sformatf("error %.1f units, bound %.0f", rx_error, ts_tolerance));
  if (sts_segs != 0 && r.frame[NVU_RES_STS_VALID])
    check_true({label, ": STS_TS against the true first path at antenna 0"},
               sts_error >= -ts_tolerance && sts_error <= ts_tolerance,
               $sformatf("error %.1f units, bound %.0f", sts_error, ts_tolerance));
  trace($sformatf("#truth %s rx_error %.2f sts_error %.2f sts_valid %0d", label, rx_error,
                  sts_error, r.frame[NVU_RES_STS_VALID]));
  $display("%s: RX_TS error %.1f units, STS_TS error %.1f units (%s)", label, rx_error,
           sts_error, data_mode());
endfunction

// STS_CFG with MARGIN from +margin=N and the reset OFFSET and PNR
task automatic set_sts_margin(int d);
  int margin;
  if (!$value$plusargs("margin=%d", margin)) return;
  wr(d, NVU_REG_STS_CFG, 32'h00A0_00F0 | (32'(margin) << NVU_STS_MARGIN_LSB));
  wr(d, NVU_REG_CTRL, 32'(1 << NVU_CTRL_COMMIT));
  trace($sformatf("#stscfg device %0d margin %0d", d, margin));
endtask

// Honest frames at +40, -40 and 0 ppm with NCO_INIT = 0
task automatic test_sts_truth();
  data_result_t r;
  longint       rmarker;
  real          offsets [3] = '{40.0, -40.0, 0.0};

  data_setup("truth");
  set_sts_margin(TAG);
  foreach (offsets[k]) begin
    string label;
    set_offset(offsets[k]);
    label = $sformatf("truth_%s%0d", (offsets[k] < 0.0) ? "neg" : "pos",
                      int'((offsets[k] < 0.0) ? -offsets[k] : offsets[k]));
    data_frame(label, r, rmarker);
    check_data_rx(r, label);
    check_sts_rx(ANCHOR, rmarker, r, label);
    check_ts_truth(r, rmarker, label);
    clear_events(TAG);
  end
endtask

// Honest frames at +-40 ppm and +-60 degrees on the carrier of +carrier=N,
// with the margin of +margin=N
task automatic test_sts_angle();
  data_result_t r;
  longint       rmarker;
  real          offsets [2] = '{40.0, -40.0};
  real          angles  [2] = '{60.0, -60.0};

  data_setup("angle");
  set_sts_margin(TAG);
  angle_fixed[ANCHOR] = 1'b1;
  foreach (offsets[i])
    foreach (angles[j]) begin
      string label;
      link_angle[ANCHOR] = angles[j];
      set_offset(offsets[i]);
      trace_channel($sformatf("angle%0d%0d", i, j));
      label = $sformatf("angle_%s40_%s60", (offsets[i] < 0.0) ? "neg" : "pos",
                        (angles[j] < 0.0) ? "neg" : "pos");
      data_frame(label, r, rmarker);
      check_data_rx(r, label);
      check_sts_rx(ANCHOR, rmarker, r, label);
      check_ts_truth(r, rmarker, label);
      clear_events(TAG);
    end
  angle_fixed[ANCHOR] = 1'b0;
endtask

// ============================================================================
// Host abort across the detection check
// ============================================================================
// A false detection on the copy of the code with nothing after it, and a
// host abort X cycles after the DETECT interrupt, one frame for every X from
// +first=N to +last=N in steps of +step=N, so that an abort falls in every
// cycle of the check and of any abandon and restart it starts. Each abort
// must raise ABORTED within the abort bound, drop afe_rx_en and leave the
// receiver idle with no later event, and a frame must be received after the
// sweep.
task automatic test_abort_sweep();
  rx_result_t r;
  longint     rmarker;
  int         first_delay;
  int         last_delay;
  int         step;
  int         decoy_symbols;
  int         lead_cycles;
  int         quiet_cycles;

  if (!$value$plusargs("first=%d", first_delay)) first_delay = 0;
  if (!$value$plusargs("last=%d", last_delay)) last_delay = 400;
  if (!$value$plusargs("step=%d", step)) step = 1;
  decoy_symbols = 3 * acq_m;
  lead_cycles   = 48 + 2 * acq_m * symbol() / 8;
  quiet_cycles  = (decoy_symbols + 2 * acq_m) * symbol() / 8 + 200;
  pick_shift();
  draw_antenna_delays();
  draw_channel(1, 0.0);
  for (int d = 0; d < 2; d++) check_time_base(d);
  configure(ANCHOR);
  configure(TAG);
  trace_channel("abort_sweep");

  for (int delay = first_delay; delay <= last_delay; delay += step) begin
    string  label;
    longint start;
    longint detected;
    longint written;
    int     rises;
    bit     seen;
    label = $sformatf("abort%0d", delay);
    rises = irq_rise[TAG].size();
    start_rx(TAG);
    start = 8 * (chan_cycle(ANCHOR) + longint'(lead_cycles));
    air[0].chan.set_preamble(code_words, lc(), spread(), decoy_symbols, '0, 0, start);
    wait_events(TAG, 1 << NVU_EVT_DETECT, lead_cycles + quiet_cycles, seen);
    check_true({label, ": false detection on the copy of the code"},
               seen && irq_rise[TAG].size() > rises, $sformatf("events 0x%0h", events_of(TAG)));
    if (!(seen && irq_rise[TAG].size() > rises)) begin
      air[0].chan.stop_preamble();
      wr(TAG, NVU_REG_CTRL, 32'(1 << NVU_CTRL_ABORT));
      repeat (20) @(posedge clk);
      clear_events(TAG);
      continue;
    end
    detected = irq_rise[TAG][rises];
    while (sys_cycle[TAG] < detected + delay) @(posedge clk);
    written = sys_cycle[TAG];
    wr(TAG, NVU_REG_CTRL, 32'(1 << NVU_CTRL_ABORT));
    repeat (NVU_ABORT_BOUND + 4) @(posedge clk);
    check_true({label, ": afe_rx_en low within the abort bound"}, afe_rx_en[TAG] === 1'b0,
               $sformatf("abort written in cycle %0d, DETECT in %0d", written, detected));
    poll_events(TAG);
    check_true({label, ": ABORTED raised"}, events_of(TAG)[NVU_EVT_ABORTED],
               $sformatf("events 0x%0h", events_of(TAG)));
    clear_events(TAG);
    repeat (quiet_cycles) @(posedge clk);
    poll_events(TAG);
    check_true({label, ": receiver idle after the abort"},
               events_of(TAG) == 0 && afe_rx_en[TAG] === 1'b0,
               $sformatf("events 0x%0h, afe_rx_en %b", events_of(TAG), afe_rx_en[TAG]));
    air[0].chan.stop_preamble();
    clear_events(TAG);
  end

  one_frame("after_aborts", rx_limit(), r, rmarker);
  check_rx(TAG, ANCHOR, rmarker, r, "after_aborts");
endtask
