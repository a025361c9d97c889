// ============================================================================
// nvu_tb_e2e_levels.sv : statistics, acquisition and signal-level tests
// ============================================================================

// ============================================================================
// Statistics of a reception that fails after its SFD
// ============================================================================
// A long frame is received first, so its ACC_COUNT differs from any count
// that the short frame after it can reach. The short frame loses its PHR to
// a noise burst and must report its own coherent count.
task automatic test_acc_phr_fail();
  data_result_t r;
  longint       rmarker;
  logic [31:0]  acc_long;
  logic [31:0]  acc_fail;
  int           long_psr;
  int           short_psr;
  real          ppm;

  if (!$value$plusargs("longpsr=%d", long_psr)) long_psr = 220;
  short_psr = psr;
  if (!$value$plusargs("ppm=%f", ppm)) ppm = 0.0;
  draw_payload(20);

  // long frame, received
  psr = long_psr;
  data_setup("acc_long");
  set_offset(ppm);
  mode_name = data_mode();
  data_frame("acc_long", r, rmarker);
  check_data_rx(r, "acc_long");
  rd(TAG, NVU_REG_ACC_COUNT, acc_long);
  check_true("acc_long: ACC_COUNT of the long frame above the short frame's bound",
             acc_long[12:0] > short_psr + 1 && acc_long[12:0] <= long_psr + 1,
             $sformatf("ACC_COUNT 0x%08h", acc_long));
  clear_events(TAG);
  clear_events(ANCHOR);

  // short frame, PHR lost
  psr = short_psr;
  pick_shift();
  draw_payload(20);
  configure_data(ANCHOR);
  configure_data(TAG);
  load_payload(ANCHOR);
  mode_name = data_mode();
  start_rx(TAG);
  send_frame(ANCHOR, data_lead(), rmarker);
  trace($sformatf("#send acc_fail %0d", rmarker));
  fork
    check_data_tx(ANCHOR, rmarker, "acc_fail");
    collect_data(TAG, data_limit(), r);
    noise_burst(4, 24, 300.0, rmarker, 1);
  join
  trace_rx(TAG, r, "acc_fail");
  rd(TAG, NVU_REG_ACC_COUNT, acc_fail);
  check_true("acc_fail: PHR_ERR with a failed set holding statistics",
             r.events[NVU_EVT_PHR_ERR] && r.frame[NVU_RES_FAILED]
             && r.frame[NVU_RES_STATS_VALID] && !r.rx_info[17],
             $sformatf("events 0x%0h, RES_FRAME 0x%08h, RX_INFO 0x%08h", r.events, r.frame,
                       r.rx_info));
  check_true($sformatf("acc_fail: ACC_COUNT of the failed frame within PSR + 1 = %0d",
                       short_psr + 1), acc_fail[12:0] <= short_psr + 1,
             $sformatf("%0d coherent, %0d skipped, previous frame %0d", acc_fail[12:0],
                       acc_fail[28:16], acc_long[12:0]));
  $display("acc_fail: ACC_COUNT %0d coherent, %0d skipped, previous frame %0d", acc_fail[12:0],
           acc_fail[28:16], acc_long[12:0]);
endtask

// ============================================================================
// Acquisition rounds on a quiet channel
// ============================================================================
// Hunt sample m counts from lane 0 of the first hunting cycle H, as the
// acquisition rounds do, so round r holds samples r M N to (r + 1) M N - 1.

// Channel sample of antenna 0 that reaches the tag's ADC as hunt sample m
function automatic longint hunt_sample(longint hunt, longint m);
  return 8 * (hunt - rx_offset[TAG]) + m;
endfunction

function automatic int round_samples();
  return acq_m * symbol();
endfunction

// Immediate RX at the tag, returning H
task automatic start_hunt(output longint hunt);
  rx_en_rise[TAG] = -1;
  start_rx(TAG);
  while (rx_en_rise[TAG] < 0) @(posedge clk);
  hunt = rx_en_rise[TAG];
endtask

// Delayed TX from the anchor whose first preamble sample arrives over path 0
// at hunt sample m plus the fraction of the path delay
task automatic send_at_hunt_sample(longint hunt, longint m, output longint rmarker);
  longint target;
  longint trial;
  longint first;
  real    shift;
  target = wrap(1024 * hunt + time_shift[TAG] + 128 * m);
  trial  = wrap((now_units(ANCHOR) + 1024 * 64 + 128 * shr_samples()) & ~longint'(127));
  shift  = -time_diff(arrival(ANCHOR, wrap(trial - 128 * shr_samples()), 0), target);
  rmarker = wrap(trial + 128 * longint'($floor(shift / 128.0 + 0.5)));
  first = wrap(rmarker - 128 * shr_samples());
  check_true("bench schedule: first preamble sample 32 cycles after now or later",
             signed_diff(first, now_units(ANCHOR)) > 1024 * 32,
             $sformatf("%0d units ahead", signed_diff(first, now_units(ANCHOR))));
  set_frame_reference(ANCHOR, rmarker);
  wr(ANCHOR, NVU_REG_DX_TIME_LO, rmarker[31:0]);
  wr(ANCHOR, NVU_REG_DX_TIME_HI, {24'd0, rmarker[39:32]});
  wr(ANCHOR, NVU_REG_CTRL, 32'((1 << NVU_CTRL_COMMIT) | (1 << NVU_CTRL_TX_START)
                              | (1 << NVU_CTRL_DELAYED)));
endtask

// No abandon by the detection check. The round that detected is
// reported from the traced acq_detect, whose latency from the port cycle of
// the round's last sample is NVU_RFE_LAT + NVU_ACQ_DET_LAT = 80 cycles.
task automatic check_no_restart(rx_result_t r, longint hunt, longint start, string label);
  logic [31:0] det_stat;
  longint      round;
  rd(TAG, NVU_REG_DET_STAT, det_stat);
  check_eq({label, ": DET_STAT, no abandon"}, 0, longint'(det_stat[15:8]));
  round = ((seq_detect_at[TAG] - hunt - 80) * 8 + 8) / round_samples() - 1;
  trace($sformatf("#quiet %s done %0d events %0h det_stat %08h detect %0d round %0d start %0d",
                  label, r.done, r.events, det_stat, seq_detect_at[TAG], round, start));
  $display("%s: received %0d, DET_STAT 0x%04h, last detection in round %0d, preamble from hunt sample %0d (round %0d)",
           label, r.done, det_stat[15:0], round, start, start / round_samples());
endtask

// No noise, one ADC sample of +10 in round 1, and the preamble starting
// +after=N samples after round 2 ends. Round 1 passes on the single sample
// and round 2 on the partial correlations of the first preamble symbol.
task automatic test_quiet_spike();
  rx_result_t r;
  longint     rmarker;
  longint     hunt;
  int         spike;
  int         after;
  int         sfdto;
  int         pto;

  if (!$value$plusargs("after=%d", after)) after = 1;
  if (!$value$plusargs("spike=%d", spike)) spike = round_samples() + round_samples() / 2;
  noise_sigma = 0.0;
  sfdto = frame_cycles() + 2000;
  pto   = 3 * round_samples() / 8 + frame_cycles() + 3000;
  pick_shift();
  draw_antenna_delays();
  for (int d = 0; d < 2; d++) begin
    hw_tx[d]  = 128 * (hw_tx[d] / 128);
    hw_rx[d]  = 128 * (hw_rx[d] / 128);
    ant_tx[d] = hw_tx[d];
    ant_rx[d] = hw_rx[d];
  end
  draw_channel(1, 0.0);
  offset_ppm    = 0.0;
  path_delay[0] = $floor(path_delay[0]);
  apply_channel(ANCHOR);
  apply_channel(TAG);
  configure(ANCHOR);
  configure(TAG, 0, pto, sfdto, 0);
  wr(TAG, NVU_REG_SFD_CFG, 32'h6000_0040);
  trace_channel("quiet");

  start_hunt(hunt);
  air[0].chan.set_spike(hunt_sample(hunt, longint'(spike)), 10.0);
  send_at_hunt_sample(hunt, 3 * longint'(round_samples()) + after, rmarker);
  trace($sformatf("#send quiet %0d hunt %0d spike %0d after %0d", rmarker, hunt, spike, after));
  fork
    check_tx(ANCHOR, rmarker);
    collect_rx(TAG, pto + 2000, r);
  join
  air[0].chan.set_spike(-1, 0.0);
  check_rx(TAG, ANCHOR, rmarker, r, "quiet");
  check_no_restart(r, hunt, 3 * longint'(round_samples()) + after, "quiet");
endtask

// Random frames with noise of +sigma=N LSB and PSR 32 to 40. The preamble
// starts less than one symbol after the end of hunt round 2 or 3, so that
// round holds only partial correlations and follows a tested noise round.
task automatic test_quiet_random();
  rx_result_t r;
  longint     rmarker;
  longint     hunt;
  longint     start;
  int         frames;
  int         sfdto;
  int         received;

  if (!$value$plusargs("frames=%d", frames)) frames = 10;
  if (!$value$plusargs("sigma=%f", noise_sigma)) noise_sigma = 1.0;
  received = 0;
  for (int k = 0; k < frames; k++) begin
    string label;
    label = $sformatf("quiet%0d", k);
    psr   = $urandom_range(40, 32);
    mode_name = describe_mode();
    sfdto = frame_cycles() + 2000;
    pick_shift();
    draw_antenna_delays();
    draw_channel(1, 0.0);
    offset_ppm = real'($urandom_range(20000)) / 1000.0 - 10.0;
    apply_channel(ANCHOR);
    apply_channel(TAG);
    configure(ANCHOR);
    configure(TAG, 0, 0, sfdto, 0);
    wr(TAG, NVU_REG_SFD_CFG, 32'h6000_0040);
    trace_channel(label);

    start_hunt(hunt);
    start = longint'($urandom_range(4, 3)) * round_samples() + $urandom_range(symbol() - 1, 1);
    send_at_hunt_sample(hunt, start, rmarker);
    trace($sformatf("#send %s %0d hunt %0d start %0d", label, rmarker, hunt, start));
    fork
      check_tx(ANCHOR, rmarker);
      collect_rx(TAG, frame_cycles() + sfdto + 4000, r);
    join
    check_rx(TAG, ANCHOR, rmarker, r, label);
    check_no_restart(r, hunt, start, label);
    if (r.done) received++;
    settle_reception(r.done);
  end
  $display("quiet: %0d of %0d frames received", received, frames);
endtask

// ============================================================================
// Signal level inside the AGC window
// ============================================================================
// Largest noise-free preamble sample for a path of unit amplitude, with the
// pulses of one symbol and its neighbours offset by the fraction of the delay
function automatic real preamble_peak(real fraction);
  real best;
  best = 0.0;
  for (int n = 0; n < symbol(); n++) begin
    real value;
    value = 0.0;
    for (int period = -1; period <= 1; period++)
      for (int i = 0; i < lc(); i++) begin
        int element;
        element = (code_words[2*i+:2] == 2'b01) ? 1 : (code_words[2*i+:2] == 2'b11) ? -1 : 0;
        if (element != 0)
          value += real'(element) * air[0].chan.pulse_shape(real'(n) - fraction - real'(spread() * i)
                                                            - real'(period * symbol()));
      end
    if (value < 0.0) value = -value;
    if (value > best) best = value;
  end
  return best;
endfunction

// Peak level and clipped samples at the tag's ADC port over both chains,
// until cycle last
task automatic watch_levels(longint last, output int peak, output int clipped);
  peak    = 0;
  clipped = 0;
  while (sys_cycle[TAG] < last) begin
    @(negedge clk);
    if (afe_rx_en[TAG] === 1'b1)
      for (int lane = 0; lane < NVU_CHAINS * NVU_LANES; lane++) begin
        int code_i;
        int code_q;
        code_i = int'($signed(adc_i[TAG][8*lane+:8]));
        code_q = int'($signed(adc_q[TAG][8*lane+:8]));
        if (code_i == 127 || code_i == -128 || code_q == 127 || code_q == -128) clipped++;
        if (lane < NVU_LANES) begin
          if (code_i < 0) code_i = -code_i;
          if (code_q < 0) code_q = -code_q;
          if (code_i > peak) peak = code_i;
          if (code_q > peak) peak = code_q;
        end
      end
  end
endtask

// AGC off at the reset gain, so that the level stays where the reset AGC,
// which holds the window peak between LOW = 24 and HIGH = 96, would leave it.
// The path amplitude makes the noise-free preamble peak of chain 0 a level
// drawn from +lowlevel=N to +highlevel=N steps, with noise of a thirtieth of
// it, and no sample of the preamble and SFD may clip. Frames alternate
// between the two rates.
task automatic test_level_payload();
  data_result_t r;
  longint       rmarker;
  longint       shr_end;
  logic [31:0]  clips;
  int           frames;
  int           octets;
  int           low_level;
  int           high_level;
  int           received;
  int           peak;
  int           clipped;
  real          level;
  real          fraction;

  if (!$value$plusargs("frames=%d", frames)) frames = 20;
  if (!$value$plusargs("octets=%d", octets)) octets = 39;
  if (!$value$plusargs("lowlevel=%d", low_level)) low_level = 92;
  if (!$value$plusargs("highlevel=%d", high_level)) high_level = 96;
  received = 0;
  draw_payload(octets);
  data_setup("level");
  for (int k = 0; k < frames; k++) begin
    string label;
    label     = $sformatf("level%0d", k);
    rate_high = k % 2;
    draw_payload(octets);
    mode_name = data_mode();

    // channel of this frame
    level = real'(low_level) + real'($urandom_range(1000)) / 1000.0
            * real'(high_level - low_level);
    noise_sigma = level / 30.0;
    draw_channel(1, 0.0);
    offset_ppm = real'($urandom_range(60000)) / 1000.0 - 30.0;
    fraction   = path_delay[0] + link_hw(ANCHOR) / 128.0;
    fraction   = fraction - $floor(fraction);
    amplitude  = level / preamble_peak(fraction);
    path_gain[0] = amplitude;
    apply_channel(ANCHOR);
    apply_channel(TAG);
    pick_shift();
    configure_data(ANCHOR);
    configure_data(TAG);
    wr(TAG, NVU_REG_SFD_CFG, 32'h6000_0040);
    load_payload(ANCHOR);
    trace_channel(label);
    trace($sformatf("#level %s level %.3f amplitude %.3f sigma %.3f ppm %.3f rate %0d", label,
                    level, amplitude, noise_sigma, offset_ppm, rate_high));

    // frame, with the ADC port watched up to the RMARKER
    start_rx(TAG);
    send_frame(ANCHOR, data_lead(), rmarker);
    trace($sformatf("#send %s %0d", label, rmarker));
    shr_end = longint'($floor(arrival(ANCHOR, rmarker, 0) / 1024.0));
    fork
      check_data_tx(ANCHOR, rmarker, label);
      collect_data(TAG, data_limit(), r);
      watch_levels(shr_end, peak, clipped);
    join
    trace_rx(TAG, r, label);
    check_rx_ts(r, rmarker, label);
    check_data_rx(r, label);
    check_eq({label, ": bench level, no ADC sample of the preamble and SFD clipped"}, 0, clipped);
    rd(TAG, NVU_REG_CLIP_CNT, clips);
    if (r.done && !r.events[NVU_EVT_PAY_ERR] && !r.events[NVU_EVT_PHR_ERR]) received++;
    $display("%s: level %.1f (preamble peak %0d), amplitude %.1f, %.2f ppm, %s, events 0x%0h, RX_INFO 0x%08h, CLIP_CNT 0x%08h",
             label, level, peak, amplitude, offset_ppm, rate_high ? "27.2 Mb/s" : "6.8 Mb/s",
             r.events, r.rx_info, clips);
    if (!r.done && (r.events & EVT_DATA_END) == 0) begin
      wr(TAG, NVU_REG_CTRL, 32'(1 << NVU_CTRL_ABORT));
      repeat (20) @(posedge clk);
    end
    clear_events(TAG);
    clear_events(ANCHOR);
  end
  $display("level: %0d of %0d frames received with their payload", received, frames);
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic run_levels_test(string name);
  case (name)
    "levels_acc_phr": test_acc_phr_fail();
    "levels_quiet":   test_quiet_spike();
    "levels_quiet_random": test_quiet_random();
    "levels_level":   test_level_payload();
    default:          fail("test name", "a known test", name);
  endcase
endtask
