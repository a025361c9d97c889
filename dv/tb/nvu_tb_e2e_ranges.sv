// ============================================================================
// nvu_tb_e2e_ranges.sv : receptions across offset, preload and preamble ranges
// ============================================================================

// ============================================================================
// Shared steps
// ============================================================================
// Signed offset of frame k of a sweep from +lo=N to +hi=N ppm in magnitude,
// each magnitude sent once with either sign
function automatic real sweep_offset(int k, int frames, real low, real high);
  int  steps;
  real magnitude;
  steps = frames / 2 - 1;
  magnitude = (steps > 0) ? low + (high - low) * real'(k / 2) / real'(steps) : low;
  return (k % 2) ? -magnitude : magnitude;
endfunction

// New path delay and phase at the given offset, with the channel traced.
// The tag's own channel carries no frame but still renders at the reverse
// offset, so its drift reference is moved to the present. Otherwise the
// drift since the last reference outgrows the channel latency at several
// hundred ppm.
function automatic void ranges_channel(real ppm, string label);
  draw_channel(1, 0.0);
  offset_ppm = ppm;
  apply_channel(ANCHOR);
  apply_channel(TAG);
  set_frame_reference(TAG, now_units(TAG));
  trace_channel(label);
endfunction

// The results of a data frame that check_rx reads beside those of collect_data
task automatic ranges_results(data_result_t d, output rx_result_t r);
  r.done     = d.done;
  r.events   = d.events;
  r.frame    = d.frame;
  r.rx_ts    = d.rx_ts;
  r.rmarker  = d.rmarker;
  r.fp_index = d.fp_index;
  r.slips    = d.slips;
  rd(TAG, NVU_REG_FP_AMP, r.fp_amp);
  rd(TAG, NVU_REG_PEAK_AMP, r.peak_amp);
  rd(TAG, NVU_REG_NOISE, r.noise);
  rd(TAG, NVU_REG_ACC_COUNT, r.acc_count);
  rd(TAG, NVU_REG_PDOA, r.pdoa);
  rd(TAG, NVU_REG_CFO_PPM, r.cfo_ppm);
  rd(TAG, NVU_REG_CFO_NCO, r.cfo_nco);
endtask

// A frame with payload: received with the payload that was sent, and the
// timestamp, offset, slips and RMARKER of check_rx
task automatic ranges_data_check(data_result_t d, longint rmarker, string label);
  rx_result_t r;
  logic [31:0] det_stat;
  check_data_rx(d, label);
  ranges_results(d, r);
  rd(TAG, NVU_REG_DET_STAT, det_stat);
  rx_tail = tail_samples();
  check_rx(TAG, ANCHOR, rmarker, r, label);
  rx_tail = 0;
  $display("%s: %.3f ppm, events 0x%0h, CFO_PPM %.3f, ACC_COUNT %0d, SLIPS %0d, DET_STAT 0x%04h",
           label, link_ppm(ANCHOR), d.events, real'($signed(r.cfo_ppm)) / 65536.0,
           r.acc_count[12:0], $signed(r.slips[15:0]), det_stat[15:0]);
endtask

// CFO_PPM and CFO_NCO of a received frame within the bound of check_rx. The
// slip count is left out, because slips go on after the frame until the
// reception ends, which at several hundred ppm adds slips beyond the drift
// over the frame that check_rx allows.
function automatic void check_offset(rx_result_t r, string label);
  real ppm_seen;
  real word_error;
  real bound;
  bound      = ppm_bound();
  ppm_seen   = real'($signed(r.cfo_ppm)) / 65536.0;
  word_error = real'($signed(r.cfo_nco[23:0]) - nco_word(link_ppm(ANCHOR))) / real'(nco_word(1.0));
  check_true({label, $sformatf(": CFO_PPM within %.0f ppm of the sender's offset", bound)},
             ppm_seen - link_ppm(ANCHOR) <= bound && link_ppm(ANCHOR) - ppm_seen <= bound,
             $sformatf("%.4f ppm, true %.4f ppm", ppm_seen, link_ppm(ANCHOR)));
  check_true({label, $sformatf(": CFO_NCO within %.0f ppm of the true word", bound)},
             word_error <= bound && -word_error <= bound,
             $sformatf("word %0d, true %0d", $signed(r.cfo_nco[23:0]),
                       nco_word(link_ppm(ANCHOR))));
endfunction

// Delayed RX that starts to hunt at a device time of the tag
task automatic start_rx_at(longint units);
  wr(TAG, NVU_REG_DX_TIME_LO, units[31:0]);
  wr(TAG, NVU_REG_DX_TIME_HI, {24'd0, units[39:32]});
  wr(TAG, NVU_REG_CTRL, 32'((1 << NVU_CTRL_COMMIT) | (1 << NVU_CTRL_RX_START)
                            | (1 << NVU_CTRL_DELAYED)));
endtask

// A data frame whose first preamble sample reaches the tag's ADC port early
// samples after the tag starts to hunt, as a delayed RX placed on an
// expected frame does. The hunt starts about 300 cycles after the call.
task automatic hunt_data_frame(string label, int early, output data_result_t d,
                               output longint rmarker);
  longint first_arrival;
  int     lead;
  lead = 300 + early / 8;
  send_frame(ANCHOR, lead, rmarker);
  first_arrival = longint'($floor(arrival(ANCHOR, rmarker, 0))) - 128 * shr_samples();
  start_rx_at(wrap(first_arrival - 128 * longint'(early)));
  trace($sformatf("#send %s %0d hunt %0d samples ahead", label, rmarker, early));
  fork
    check_data_tx(ANCHOR, rmarker, label);
    collect_data(TAG, lead + data_limit(), d);
  join
  trace_rx(TAG, d, label);
endtask

// ============================================================================
// Slip between commit and confirm
// ============================================================================
// Frames with payload at offsets where a slip often falls between
// sfd_commit and sfd_confirm and moves the RMARKER, swept over +frames=N
// from +lo=N to +hi=N ppm of both signs, NCO_INIT = 0 and the soft SFD
// rule. Every frame must be received with its payload.
task automatic test_slip_confirm();
  data_result_t d;
  longint       rmarker;
  int           frames;
  real          low;
  real          high;
  int           length;

  if (!$value$plusargs("frames=%d", frames)) frames = 16;
  if (!$value$plusargs("lo=%f", low)) low = 30.2;
  if (!$value$plusargs("hi=%f", high)) high = 31.4;
  if (!$value$plusargs("sigma=%f", noise_sigma)) noise_sigma = 0.7;
  if (!$value$plusargs("rate=%d", rate_high)) rate_high = 0;
  if (!$value$plusargs("len=%d", length)) length = 24;
  draw_payload(length);
  data_setup("slip_confirm");
  wr(TAG, NVU_REG_SFD_CFG, SFD_RULE_SOFT);

  for (int k = 0; k < frames; k++) begin
    string label;
    label = $sformatf("confirm%0d", k);
    ranges_channel(sweep_offset(k, frames, low, high), label);
    draw_payload(payload_len);
    load_payload(ANCHOR);
    data_frame(label, d, rmarker);
    ranges_data_check(d, rmarker, label);
    settle_reception(d.done);
  end
endtask

// ============================================================================
// Held frame after a closed-loop frame
// ============================================================================
// Pairs of frames without a reset between them: a closed-loop frame at an
// offset from +lo=N to +hi=N ppm, of alternating sign unless +sign=N fixes
// it, then CFO_CFG.HOLD with NCO_INIT = 0 and a frame at 0 ppm. The held
// loop has rate 0 and no slips, so the drift term must be 0 and RX_TS must
// equal the sequencer formula without it, exactly.
task automatic test_hold_after_loop();
  rx_result_t r;
  longint     rmarker;
  int         pairs;
  int         sign;
  real        low;
  real        high;

  if (!$value$plusargs("frames=%d", pairs)) pairs = 4;
  if (!$value$plusargs("lo=%f", low)) low = 20.0;
  if (!$value$plusargs("hi=%f", high)) high = 40.0;
  if (!$value$plusargs("sign=%d", sign)) sign = 0;
  pick_shift();
  draw_antenna_delays();
  draw_channel(1, 0.0);
  for (int d = 0; d < 2; d++) check_time_base(d);
  configure(ANCHOR);

  for (int k = 0; k < pairs; k++) begin
    string label;
    real   ppm;

    // closed loop
    ppm = (pairs > 1) ? low + (high - low) * real'(k) / real'(pairs - 1) : low;
    if (sign < 0 || (sign == 0 && k % 2 == 1)) ppm = -ppm;
    label = $sformatf("loop%0d", k);
    cfo_hold = 0;
    configure(TAG);
    ranges_channel(ppm, label);
    one_frame(label, rx_limit(), r, rmarker);
    check_true({label, ": RX_DONE"}, r.done, $sformatf("events 0x%0h", r.events));
    if (r.done) check_rx_truth(TAG, ANCHOR, rmarker, r, label);
    settle_reception(r.done);

    // held at NCO_INIT = 0
    label = $sformatf("held%0d", k);
    cfo_hold = 1;
    configure(TAG, 0, 0, 0, 0, 0);
    ranges_channel(0.0, label);
    one_frame(label, rx_limit(), r, rmarker);
    check_rx(TAG, ANCHOR, rmarker, r, label);
    if (r.done)
      check_eq({label, ": RX_TS = RMARKER + FP_INDEX - 128 PEAK_TAP - RX antenna delay"},
               wrap(longint'(r.rmarker) + longint'(r.fp_index[15:0]) - 128 * peak_tap
                    - ant_rx[TAG]), longint'(r.rx_ts));
    settle_reception(r.done);
  end
  cfo_hold = 0;
endtask

// ============================================================================
// Offsets beyond the preload
// ============================================================================
// NCO_INIT preloads an offset of +pre=N to +pre=N + 20 ppm in magnitude and
// the channel runs +beyond=N to +beyond=N + 10 ppm further out, within the
// 50 ppm range around the preload and the 480 ppm total. The draws of each
// negative frame are sent again as a positive mirror, over +frames=N frames
// with the soft SFD rule. Every frame must be received with its timestamp.
task automatic test_preload_offset();
  rx_result_t  r;
  longint      rmarker;
  logic [31:0] det_stat;
  int          frames;
  real         pre_low;
  real         beyond_low;
  real         preload;
  real         beyond;

  if (!$value$plusargs("frames=%d", frames)) frames = 12;
  if (!$value$plusargs("pre=%f", pre_low)) pre_low = 390.0;
  if (!$value$plusargs("beyond=%f", beyond_low)) beyond_low = 25.0;
  if (!$value$plusargs("sigma=%f", noise_sigma)) noise_sigma = 1.5;
  pick_shift();
  draw_antenna_delays();
  draw_channel(1, 0.0);
  for (int d = 0; d < 2; d++) check_time_base(d);
  configure(ANCHOR);

  for (int k = 0; k < frames; k++) begin
    string label;
    real   sign;
    if (k % 2 == 0) begin
      preload = pre_low + real'($urandom_range(20000)) / 1000.0;
      beyond  = beyond_low + real'($urandom_range(10000)) / 1000.0;
    end
    sign  = (k % 2 == 0) ? -1.0 : 1.0;
    label = $sformatf("preload%0d", k);
    configure(TAG, 0, 0, 0, 0, nco_word(sign * preload));
    wr(TAG, NVU_REG_SFD_CFG, SFD_RULE_SOFT);
    ranges_channel(sign * (preload + beyond), label);
    trace($sformatf("#preload %s nco_ppm %.3f ppm %.3f", label, sign * preload,
                    sign * (preload + beyond)));
    one_frame(label, rx_limit(), r, rmarker);
    check_true({label, ": RX_DONE"}, r.done, $sformatf("events 0x%0h", r.events));
    if (r.done) begin
      check_rx_truth(TAG, ANCHOR, rmarker, r, label);
      check_offset(r, label);
    end
    rd(TAG, NVU_REG_DET_STAT, det_stat);
    $display("%s: NCO_INIT %.3f ppm, channel %.3f ppm, events 0x%0h, CFO_PPM %.3f, DET_STAT 0x%04h",
             label, sign * preload, sign * (preload + beyond), r.events,
             real'($signed(r.cfo_ppm)) / 65536.0, det_stat[15:0]);
    settle_reception(r.done);
  end
endtask

// ============================================================================
// Short preambles
// ============================================================================
// Frames with payload whose preamble reaches the ADC port k symbols and a
// random part of a symbol after the hunt starts, for k from +first=N to
// +last=N in steps of +step=N, so k = 0 puts the preamble start in the first
// symbol of the hunt. The channel runs at +ppm=N (0 unless given) with
// NCO_INIT = 0. Every frame must be received with its payload and the offset
// within the bound of check_rx. +sfdtrace=1 traces the SFD ports and the
// correlator stream of every frame.
task automatic test_short_preamble();
  data_result_t d;
  longint       rmarker;
  int           first_symbol;
  int           last_symbol;
  int           step;
  int           length;
  int           sfd_trace;
  real          ppm;

  if (!$value$plusargs("first=%d", first_symbol)) first_symbol = 0;
  if (!$value$plusargs("last=%d", last_symbol)) last_symbol = 20;
  if (!$value$plusargs("step=%d", step)) step = 1;
  if (!$value$plusargs("sigma=%f", noise_sigma)) noise_sigma = 4.0;
  if (!$value$plusargs("rate=%d", rate_high)) rate_high = 0;
  if (!$value$plusargs("len=%d", length)) length = 20;
  if (!$value$plusargs("ppm=%f", ppm)) ppm = 0.0;
  if (!$value$plusargs("sfdtrace=%d", sfd_trace)) sfd_trace = 0;
  if (step < 1) step = 1;
  draw_payload(length);
  data_setup("short_preamble", 0, 0, guard_sfdto());

  for (int k = first_symbol; k <= last_symbol; k += step) begin
    string label;
    label = $sformatf("hunt%0d", k);
    ranges_channel(ppm, label);
    draw_payload(payload_len);
    load_payload(ANCHOR);
    if (sfd_trace != 0) sfd_trace_on(1'b1);
    hunt_data_frame(label, k * symbol() + $urandom_range(symbol() - 1), d, rmarker);
    if (sfd_trace != 0) sfd_trace_on(1'b0);
    ranges_data_check(d, rmarker, label);
    settle_reception(d.done);
  end
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic run_ranges_test(string name);
  case (name)
    "slip_confirm":    test_slip_confirm();
    "hold_after_loop": test_hold_after_loop();
    "preload_offset":  test_preload_offset();
    "short_preamble":  test_short_preamble();
    default:           run_test(name);
  endcase
endtask
