// ============================================================================
// nvu_tb_e2e_tests.sv : end-to-end ranging tests for nvu_tb_e2e
// ============================================================================
// Included in the test class of nvu_tb_e2e, so every name of the bench is
// visible here.

localparam int EVT_RX_FAIL = (1 << NVU_EVT_PTO) | (1 << NVU_EVT_SFDTO) | (1 << NVU_EVT_FTO)
                           | (1 << NVU_EVT_SFD_FAIL);
localparam int EVT_TARGET_END = EVT_RX_FAIL | (1 << NVU_EVT_PHR_ERR);

// ============================================================================
// Shared steps
// ============================================================================
function automatic void trace_channel(string label);
  for (int src = 0; src < 2; src++)
    trace($sformatf("#channel %s %0d latency %0d reference %0d ppm %.9g tx_offset %0d rx_offset %0d sigma %.9g phase0 %.9g phase1 %.9g angle %.6f delay1 %.9g",
                    label, src, (src == 0) ? air[0].chan.latency : air[1].chan.latency,
                    (src == 0) ? air[0].chan.reference : air[1].chan.reference,
                    (src == 0) ? air[0].chan.ppm : air[1].chan.ppm, tx_offset[src],
                    rx_offset[1-src], noise_sigma,
                    (src == 0) ? air[0].chan.antenna_phase[0] : air[1].chan.antenna_phase[0],
                    (src == 0) ? air[0].chan.antenna_phase[1] : air[1].chan.antenna_phase[1],
                    link_angle[src],
                    (src == 0) ? air[0].chan.antenna_delay[1] : air[1].chan.antenna_delay[1]));
  for (int p = 0; p < path_count; p++)
    trace($sformatf("#path %s %0d %.9g %.9g %.9g", label, p, path_delay[p], path_gain[p],
                    path_phase[p]));
  trace($sformatf("#config %s peak_tap %0d cir_shift %0d acq_m %0d ant_tx0 %0d ant_tx1 %0d ant_rx0 %0d ant_rx1 %0d chain %0d fp_noise %0d fp_peak %0d acq_cfar %0d hold %0d scale %0d",
                  label, peak_tap, cir_shift, acq_m, ant_tx[0], ant_tx[1], ant_rx[0], ant_rx[1],
                  chain, fp_noise, fp_peak, acq_cfar, cfo_hold, cfo_scale()));
  trace($sformatf("#hw %s hw_tx0 %0d hw_tx1 %0d hw_rx0 %0d hw_rx1 %0d ppm %.6f", label, hw_tx[0],
                  hw_tx[1], hw_rx[0], hw_rx[1], offset_ppm));
endfunction

// Physical delays of both devices, with ANT_DLY programmed to match;
// +rxdelay=N fixes both antenna-to-ADC delays
function automatic void draw_antenna_delays();
  int fixed_rx;
  for (int d = 0; d < 2; d++) begin
    hw_tx[d]  = $urandom_range(20000);
    hw_rx[d]  = $value$plusargs("rxdelay=%d", fixed_rx) ? fixed_rx : $urandom_range(20000);
    ant_tx[d] = hw_tx[d];
    ant_rx[d] = hw_rx[d];
  end
endfunction

// Pulse-port checks of a frame whose TX_DONE was taken by other firmware
function automatic void check_tx_port(int d, longint rmarker, string label);
  longint first;
  int     first_code;
  longint expected;
  int     nonzero;
  first = to_bench(d, rmarker) / 128 - shr_samples();
  first_code = 0;
  while (code_words[2*first_code+:2] == 2'b00 || code_words[2*first_code+:2] == 2'b10)
    first_code++;
  nonzero = 0;
  for (int i = 0; i < lc(); i++) if (code_words[2*i] == 1'b1) nonzero++;
  expected = longint'(psr) * nonzero;
  for (int j = 0; j < sfd_symbols(); j++) if (rx_sfd_table[2*j] == 1'b1) expected += nonzero;
  check_eq({label, ": first pulse sample"}, first + first_code * spread(), tx_first_pulse[d]);
  check_eq({label, ": pulse count"}, expected, tx_pulses[d]);
endfunction

// One frame from the anchor to the tag; the tag is armed first
task automatic one_frame(string label, int rx_limit, output rx_result_t r,
                         output longint rmarker);
  start_rx(TAG);
  send_frame(ANCHOR, frame_lead(), rmarker);
  trace($sformatf("#send %s %0d", label, rmarker));
  fork
    check_tx(ANCHOR, rmarker);
    collect_rx(TAG, rx_limit, r);
  join
endtask

function automatic int rx_limit();
  return frame_lead() + frame_cycles() + 4000;
endfunction

// ============================================================================
// Single frame in any mode, optional multipath, offset and CIR readout
// ============================================================================
task automatic test_frame();
  rx_result_t r;
  longint     rmarker;
  int         paths;
  int         first_db;
  int         preload;
  int         read_back;
  int         dump;
  int         nco_init;

  if (!$value$plusargs("paths=%d", paths)) paths = 1;
  if (!$value$plusargs("firstdb=%d", first_db)) first_db = -6;
  if (!$value$plusargs("preload=%d", preload)) preload = 0;
  if (!$value$plusargs("cir=%d", read_back)) read_back = 0;
  if (!$value$plusargs("dump=%d", dump)) dump = 0;
  if (!$value$plusargs("sigma=%f", noise_sigma)) noise_sigma = 2.0;

  pick_shift();
  draw_antenna_delays();
  draw_channel(paths, real'(first_db));
  for (int d = 0; d < 2; d++) check_time_base(d);
  configure(ANCHOR);
  nco_init = preload ? nco_word(offset_ppm) : 0;
  configure(TAG, 0, 0, 0, 0, nco_init);
  trace_channel("frame");
  dump_adc[TAG] = (dump != 0);
  irq_rise[TAG].delete();
  one_frame("frame", rx_limit(), r, rmarker);
  dump_adc[TAG] = 1'b0;
  if (irq_rise[TAG].size() > 0) trace($sformatf("#irq %0d %0d", TAG, irq_rise[TAG][0]));

  // Receiver set-up for the CIR model
  if (dump != 0)
    trace($sformatf("#rxcfg frame sfd %08h nco %0d skip %0d", rx_sfd_table, nco_init,
                    r.acc_count[28:16]));
  check_rx(TAG, ANCHOR, rmarker, r, "frame");
  if (read_back && r.done) begin
    trace_cirs(TAG, "frame", symbol());
    check_cir_peak(chain, symbol(), r, arrival(ANCHOR, rmarker, strongest_path()), "frame");
  end
endtask

// ============================================================================
// System time wrapping mid-frame
// ============================================================================
// The time counter is preloaded by a deposit into nvu_seq in the first cycle
// after a reset, when the step assertion does not yet look back. The path
// comes from NVU_TB_TIME_PATH, the counter's name inside nvu_top.
localparam longint WRAP_CYCLES = 64'h4000_0000;
localparam int     WRAP_LEAD   = 4000;

task automatic deposit_time(int d, longint cycles);
  deposit_cycles = cycles;
  deposit_device = d;
  wait (deposit_device < 0);
  time_shift[d] = wrap(cycles * 1024);
  if (d == 0) device[0].dut.top_chk.time_shift = time_shift[0];
  else device[1].dut.top_chk.time_shift = time_shift[1];
endtask

// Reset both devices and preload their times; the tag runs skew cycles
// ahead of the anchor
task automatic restart_with_time(longint anchor_cycles, longint skew);
  @(negedge clk);
  rst_n[ANCHOR] = 1'b0;
  rst_n[TAG]    = 1'b0;
  repeat (3) @(posedge clk);
  @(negedge clk);
  rst_n[ANCHOR] = 1'b1;
  wait (sys_cycle[ANCHOR] == 0);
  @(negedge clk);
  deposit_time(ANCHOR, anchor_cycles);
  repeat ($urandom_range(12, 3)) @(posedge clk);
  @(negedge clk);
  rst_n[TAG] = 1'b1;
  wait (sys_cycle[TAG] == 0);
  @(negedge clk);
  deposit_time(TAG, anchor_cycles + sys_cycle[ANCHOR] + skew);
  repeat (2) @(posedge clk);
endtask

task automatic send_frame_at(int d, longint rmarker);
  set_frame_reference(d, rmarker);
  wr(d, NVU_REG_DX_TIME_LO, rmarker[31:0]);
  wr(d, NVU_REG_DX_TIME_HI, {24'd0, rmarker[39:32]});
  wr(d, NVU_REG_CTRL, 32'((1 << NVU_CTRL_COMMIT) | (1 << NVU_CTRL_TX_START)
                          | (1 << NVU_CTRL_DELAYED)));
endtask

task automatic wrap_frame(string label, longint rmarker, output rx_result_t r);
  configure(ANCHOR);
  configure(TAG);
  for (int d = 0; d < 2; d++) check_time_base(d);
  trace_channel(label);
  start_rx(TAG);
  send_frame_at(ANCHOR, rmarker);
  fork
    check_tx(ANCHOR, rmarker);
    collect_rx(TAG, WRAP_LEAD + rx_limit(), r);
  join
  check_rx(TAG, ANCHOR, rmarker, r, label);
endtask

task automatic test_wrap();
  rx_result_t  r;
  longint      rmarker;
  longint      delay_units;
  longint      skew;
  logic [39:0] tx_ts;

`ifndef NVU_TB_TIME_PATH
  fail("time counter path", "NVU_TB_TIME_PATH defined for the deposit", "undefined");
  return;
`endif
  pick_shift();
  draw_antenna_delays();
  draw_channel(1, 0.0);

  // frame 1: the wrap falls in the preamble at both devices, so the first
  // preamble sample lies before it and the RMARKER after it
  restart_with_time(WRAP_CYCLES - WRAP_LEAD, 0);
  rmarker = wrap(128 * 20 * longint'(symbol()));
  wrap_frame("wrap_preamble", rmarker, r);
  check_true("TX schedule straddles the wrap", rmarker < 128 * shr_samples(),
             $sformatf("RMARKER %0d", rmarker));
  check_true("received RMARKER lies after the wrap", r.done && longint'(r.rmarker) < TIME_HALF,
             $sformatf("RMARKER %0d", r.rmarker));
  delay_units = longint'(time_diff(arrival(ANCHOR, rmarker, 0), rmarker));

  // frame 2: TX_TS = RMARKER + ANT_DLY.TX wraps at the anchor, and the tag's
  // RMARKER lies after its wrap while RX_TS (less ANT_DLY.RX) lies before it
  hw_tx[ANCHOR]  = 20000;
  ant_tx[ANCHOR] = 20000;
  delay_units    = delay_units - link_hw(ANCHOR);
  hw_rx[TAG]     = 30000;
  ant_rx[TAG]    = 30000;
  apply_channel(ANCHOR);
  delay_units    = delay_units + link_hw(ANCHOR);
  rmarker        = wrap(-128 * 64);
  skew = (10000 - (rmarker - TIME_MOD) - delay_units) / 1024;
  restart_with_time(WRAP_CYCLES - WRAP_LEAD, skew);
  trace($sformatf("#wrap skew %0d delay %0d", skew, delay_units));
  wrap_frame("wrap_timestamps", rmarker, r);
  rd_time(ANCHOR, NVU_REG_TX_TS_LO, tx_ts);
  check_true("TX_TS lies after the wrap and its RMARKER before it",
             longint'(tx_ts) < TIME_HALF && rmarker >= TIME_HALF,
             $sformatf("RMARKER %0d TX_TS %0d", rmarker, tx_ts));
  check_true("RX_TS lies before the wrap and the received RMARKER after it",
             r.done && longint'(r.rx_ts) >= TIME_HALF && longint'(r.rmarker) < TIME_HALF,
             $sformatf("RMARKER %0d RX_TS %0d", r.rmarker, r.rx_ts));
endtask

// ============================================================================
// Accuracy targets: line-of-sight frames at 30 dB accumulated-CIR PNR
// ============================================================================
// The accumulated-CIR PNR of a frame is the despread peak of a path on a
// sample instant over the RMS noise of a tap. With path amplitude A, code
// weight W, n coherently accumulated symbols (ACC_COUNT) and noise sigma per
// component (ADC rounding included) it is A W n / (sigma sqrt(2 W n)), so
//   sigma = A sqrt(W n / 2) / 10^(PNR / 20).
// n is known only after the frame, so each frame takes the mean ACC_COUNT of
// the frames received before it (TARGET_ACC for the first), and the summary
// forms the PNR of every frame from its own noise and ACC_COUNT.
localparam real TARGET_PNR_DB    = 30.0;
localparam int  TARGET_ACC       = 48;
localparam real TARGET_AMPLITUDE = 16.0;

// At this PNR a symbol's correlation peak is about five times the mean noise
// magnitude, so the slot statistic gains only twofold and CFAR drops to 1.625.
// Single SFD decisions also fail at this PNR, so two mismatches are allowed.
localparam int  TARGET_CFAR      = 'h1A;
localparam int  TARGET_SFD_ERRS  = 2;

function automatic real code_weight();
  int weight;
  weight = 0;
  for (int i = 0; i < lc(); i++) if (code_words[2*i] == 1'b1) weight++;
  return real'(weight);
endfunction

// Noise of the channel for a PNR at n accumulated symbols, less the ADC
// rounding noise of 1/12 LSB^2 per component
function automatic real pnr_sigma(real pnr_db, real symbols);
  real total;
  total = $sqrt(symbols * code_weight() / 2.0) * amplitude / (10.0 ** (pnr_db / 20.0));
  return $sqrt(total * total - 1.0 / 12.0);
endfunction

// Running mean of ACC_COUNT over the received frames of a run
real acc_sum    = 0.0;
int  acc_frames = 0;

function automatic real acc_estimate(int first_guess);
  return (acc_frames == 0) ? real'(first_guess) : acc_sum / real'(acc_frames);
endfunction

function automatic void count_accumulation(rx_result_t r);
  if (!r.done) return;
  acc_sum += real'(r.acc_count[12:0]);
  acc_frames++;
endfunction

// Fractional delay of the anchor-to-tag path at the tag's sample grid
function automatic real link_fraction();
  real position;
  position = path_delay[0] + link_hw(ANCHOR) / 128.0;
  return position - $floor(position);
endfunction

// Only TS_READY drives irq while the frame runs, so the first irq rise is the
// TS_READY cycle plus the fixed interrupt latency. Failures are polled.
task automatic collect_target(int d, int limit, output rx_result_t r, output longint ts_ready);
  longint deadline;
  int     rises;

  ts_ready = -1;
  rises = irq_rise[d].size();
  wr(d, NVU_REG_IRQ_EN, 32'(1 << NVU_EVT_TS_READY));
  deadline = longint'(abs_cycle) + limit;
  while (!(events[d][NVU_EVT_RX_DONE] && events[d][NVU_EVT_TS_READY])
         && (events[d] & EVT_TARGET_END) == 0 && longint'(abs_cycle) < deadline) begin
    poll_events(d);
    repeat (12) @(posedge clk);
  end
  poll_events(d);
  if (events[d][NVU_EVT_TS_READY] && irq_rise[d].size() > rises) ts_ready = irq_rise[d][rises];
  wr(d, NVU_REG_IRQ_EN, 32'h3FFFF);
  collect_rx(d, 1, r);
endtask

// A lost frame must have been ended by one of the failure rules of the
// sequencer, with a failed result set of its own and the receiver idle. A
// receiver that is still busy is aborted so that the run can go on.
task automatic judge_lost(string label, rx_result_t r, int sfdto, longint first_cycle,
                          int last_set, output string verdict);
  logic [31:0] status;
  logic [31:0] ends;
  string       rule;
  bit          timed;

  ends = r.events & EVT_TARGET_END;
  rd(TAG, NVU_REG_STATUS, status);
  timed = 1'b0;
  rule  = "no end event";
  if (ends == 32'(1 << NVU_EVT_SFDTO)) begin
    rule  = "SFDTO";
    timed = seq_detect_at[TAG] >= first_cycle
            && seq_end_at[TAG] == seq_detect_at[TAG] + sfdto + 1;
  end else if (ends == 32'(1 << NVU_EVT_SFD_FAIL)) begin
    rule  = "SFD_FAIL";
    timed = seq_cancel_at[TAG] >= first_cycle && seq_end_at[TAG] == seq_cancel_at[TAG] + 1;
  end else if (ends == 32'(1 << NVU_EVT_PHR_ERR)) begin
    rule  = "PHR_ERR";
    timed = seq_end_at[TAG] >= first_cycle;
  end else if (ends == 32'(1 << NVU_EVT_PTO)) begin
    rule  = "PTO";
    timed = seq_end_at[TAG] >= first_cycle;
  end else if (ends != 0) rule = $sformatf("events 0x%0h", ends);

  check_true({label, ": lost frame ended by one failure rule in its cycle"},
             timed && (seq_end_evt[TAG] & ends) == ends && seq_end_failed[TAG],
             $sformatf("%s, detection %0d, taken cancel %0d, frame end %0d, end events 0x%0h",
                       rule, seq_detect_at[TAG], seq_cancel_at[TAG], seq_end_at[TAG],
                       seq_end_evt[TAG]));
  check_true({label, ": failed result set of its own"},
             r.frame[NVU_RES_FAILED] && r.frame[NVU_RES_STATS_VALID] && !r.frame[NVU_RES_IS_TX]
             && (last_set < 0 || int'(r.frame[15:0]) == ((last_set + 1) & 16'hFFFF)),
             $sformatf("RES_FRAME 0x%08h, set before %0d", r.frame, last_set));
  check_true({label, ": receiver idle after the lost frame"}, !status[NVU_STATUS_BUSY],
             $sformatf("STATUS 0x%08h", status));
  verdict = $sformatf("lost by %s %0d cycles after detection, set %0d failed, receiver %s",
                      rule, seq_end_at[TAG] - seq_detect_at[TAG], r.frame[15:0],
                      status[NVU_STATUS_BUSY] ? string'("still busy (hang)") : string'("idle"));
  if (status[NVU_STATUS_BUSY]) begin
    wr(TAG, NVU_REG_CTRL, 32'(1 << NVU_CTRL_ABORT));
    repeat (20) @(posedge clk);
  end
  clear_events(TAG);
endtask

// Payload of a received frame: one that is reported good must equal the one
// sent, and one that is not must say so in RX_INFO or PAY_ERR
task automatic judge_payload(string label, rx_result_t r, output string verdict,
                             output bit reported);
  logic [31:0]  rx_info;
  byte unsigned octets [$];
  bit           good;
  int           wrong;

  rd(TAG, NVU_REG_RX_INFO, rx_info);
  read_rx_buffer(TAG, payload_len, octets);
  good  = rx_info[17] && !rx_info[19] && !r.events[NVU_EVT_PAY_ERR];
  wrong = (rx_info[9:0] == 10'(payload_len)) ? 0 : 1;
  foreach (payload[i]) if (octets[i] != payload[i]) wrong++;
  check_true({label, ": no payload reported good that differs from the one sent"},
             !(good && wrong != 0),
             $sformatf("RX_INFO 0x%08h, %0d of %0d octets or the length differ", rx_info,
                       wrong, payload_len));
  reported = !good;
  if (!good) verdict = $sformatf("payload error reported (RX_INFO 0x%08h)", rx_info);
  else if (wrong != 0) verdict = "payload reported good but different";
  else verdict = "payload equal";
endtask

task automatic test_target();
  rx_result_t r;
  longint     rmarker;
  longint     ts_ready;
  longint     latency;
  int         frames;
  int         pto;
  int         sfdto;
  int         detected;
  int         confirmed;
  int         received;
  longint     first_cycle;
  real        truth;
  real        error;
  real        last_arrival;
  real        phase [2];
  int         noise_first;
  int         first_guess;
  int         sfd_cfg;
  int         length;
  int         last_set;
  bit         last_lost;
  string      verdict;
  string      data_verdict;
  bit         reported;
  string      off_frames;
  int         lost_by [string];
  int         after_lost [2];
  int         off_count;
  int         payload_errors;
  int         adc_frame;

  if (!$value$plusargs("frames=%d", frames)) frames = 10;
  if (!$value$plusargs("sfdcfg=%h", sfd_cfg)) sfd_cfg = TARGET_SFD_ERRS << NVU_SFD_ERRS_LSB;
  if (!$value$plusargs("acc=%d", first_guess)) first_guess = TARGET_ACC;
  if (!$value$plusargs("sts=%d", sts_segs)) sts_segs = 1;
  if (!$value$plusargs("len=%d", length)) length = -1;
  if (!$value$plusargs("adcframe=%d", adc_frame)) adc_frame = -1;
  if (length >= 0) draw_payload(length);
  mode_name    = data_mode();
  noise_first  = noise_first_tap();
  amplitude   = TARGET_AMPLITUDE;
  acq_cfar    = TARGET_CFAR;

  // timeouts as firmware sets them: detection within the lead and the SHR,
  // SFD confirmation within one SHR of detection
  pto   = frame_lead() + frame_cycles();
  sfdto = frame_cycles();

  pick_shift();
  draw_antenna_delays();
  draw_keys();
  for (int d = 0; d < 2; d++) check_time_base(d);
  trace($sformatf("#target_setup frames %0d pnr_db %.3f acc %0d amplitude %.3f weight %.0f sts %0d pto %0d sfdto %0d errs %0d symbol %0d sfd %0d table %0d",
                  frames, TARGET_PNR_DB, first_guess, amplitude, code_weight(), sts_segs, pto,
                  sfdto, TARGET_SFD_ERRS, symbol(), sfd_symbols(), rx_sfd_table));

  // slips, NCO loads and CIR commands into the trace, without the samples
  dump_adc[TAG]  = 1'b1;
  adc_lines[TAG] = 1'b0;

  detected       = 0;
  confirmed      = 0;
  received       = 0;
  last_set       = -1;
  last_lost      = 1'b0;
  off_frames     = "";
  off_count      = 0;
  payload_errors = 0;
  after_lost     = '{0, 0};
  for (int k = 0; k < frames; k++) begin
    string label;
    label = $sformatf("target%0d", k);
    noise_sigma = pnr_sigma(TARGET_PNR_DB, acc_estimate(first_guess));
    draw_channel(1, 0.0);
    if (length >= 0) draw_payload(length);
    configure_data(ANCHOR);
    configure_data(TAG, 0, pto, sfdto, 0);
    if (length > 0) load_payload(ANCHOR);
    wr(TAG, NVU_REG_SFD_CFG, 32'(sfd_cfg));
    trace_channel(label);

    // ADC samples of one frame only, for tracing a lost frame against the model
    adc_lines[TAG] = (k == adc_frame);
    if (k == adc_frame) trace($sformatf("#adcframe %s", label));
    first_cycle = sys_cycle[TAG];
    start_rx(TAG);
    send_frame(ANCHOR, data_lead(), rmarker);
    trace($sformatf("#send %s %0d", label, rmarker));
    fork
      check_data_tx(ANCHOR, rmarker, label);
      collect_target(TAG, data_limit(), r, ts_ready);
    join
    rx_tail = tail_samples();
    check_rx(TAG, ANCHOR, rmarker, r, label);
    rx_tail = 0;
    count_accumulation(r);

    // outcome of every frame, lost ones included
    detected  += r.events[NVU_EVT_DETECT];
    confirmed += r.events[NVU_EVT_SFD];
    received  += r.done;
    if (last_lost) after_lost[r.done]++;
    last_lost = !r.done;
    trace($sformatf("#target_rx %0d done %0d detect %0d sfd %0d events %0d", k, r.done,
                    r.events[NVU_EVT_DETECT], r.events[NVU_EVT_SFD], r.events));
    if (!r.done) begin
      // everything the ports and registers show of a lost frame, with the
      // truth and the cycles whose slip and CIR records belong to it
      trace($sformatf("#target_lost %0d ppm %.6f delay %.9g fraction %.6f arrival %.3f sigma %.6f first_cycle %0d last_cycle %0d events %0d res_frame %0d acc %0d skipped %0d slips %0d cfo_ppm %0d cfo_nco %0d rmarker %0d",
                      k, link_ppm(ANCHOR), path_delay[0], link_fraction(),
                      arrival(ANCHOR, rmarker, 0), noise_sigma, first_cycle, sys_cycle[TAG],
                      r.events, r.frame, r.acc_count[12:0], r.acc_count[28:16],
                      $signed(r.slips[15:0]), $signed(r.cfo_ppm), $signed(r.cfo_nco[23:0]),
                      r.rmarker));
      judge_lost(label, r, sfdto, first_cycle, last_set, verdict);
      last_set = int'(r.frame[15:0]);
      lost_by[rule_of(r.events)]++;
      trace($sformatf("#class %s %s", label, verdict));
      $display("%s: lost, events 0x%0h, offset %.3f ppm, fractional delay %.3f: %s", label,
               r.events, link_ppm(ANCHOR), link_fraction(), verdict);
      continue;
    end
    last_set = int'(r.frame[15:0]);

    // STS of an honest frame, and TS_READY after its last pulse at the ADC port
    latency = -1;
    if (sts_segs > 0) begin
      check_true({label, ": STS_VALID and no ATTACK"}, r.frame[NVU_RES_STS_VALID]
                 && !r.frame[NVU_RES_ATTACK] && !r.events[NVU_EVT_ATTACK],
                 $sformatf("RES_FRAME 0x%08h, events 0x%0h", r.frame, r.events));
      last_arrival = arrival(ANCHOR, rmarker + 128 * longint'(sts_samples() - NVU_STS_GAP
                                                               - (prf ? 4 : 8)), 0);
      if (ts_ready >= 0) latency = ts_ready - longint'($floor(last_arrival / 1024.0));
      check_true({label, ": TS_READY within 2,496 cycles of the last STS pulse"},
                 latency > 0 && latency <= TS_READY_BUDGET, $sformatf("%0d cycles", latency));
    end

    // truth at the tag's antennas; PDoA is chain 1 less chain 0
    truth = antenna_arrival(ANCHOR, rmarker, 0);
    error = real'(signed_diff(longint'(r.rx_ts), longint'($floor(truth))))
            - (truth - $floor(truth));

    // class of a received frame
    verdict = "received";
    if (error > ts_tolerance || error < -ts_tolerance) begin
      verdict = $sformatf("received with RX_TS %.1f units (%.2f symbols) from the truth",
                          error, error / (128.0 * real'(symbol())));
      off_frames = $sformatf("%s %s (%.2f symbols)", off_frames, label,
                             error / (128.0 * real'(symbol())));
      off_count++;
    end
    if (sts_segs > 0 && !r.frame[NVU_RES_STS_VALID])
      verdict = {verdict, r.frame[NVU_RES_ATTACK] ? ", ATTACK" : ", STS_VALID clear"};
    if (length >= 0) begin
      judge_payload(label, r, data_verdict, reported);
      payload_errors += reported;
      verdict = {verdict, ", ", data_verdict};
    end
    trace($sformatf("#class %s %s", label, verdict));
    $display("%s: %s", label, verdict);

    // noise taps and first-path window of both chains for the model
    trace_cirs(TAG, label, peak_tap + 9 - noise_first, noise_first);
    phase[0] = air[0].chan.antenna_phase[0];
    phase[1] = air[0].chan.antenna_phase[1];
    trace($sformatf("#target %0d ppm %.6f delay %.9g truth %.3f rx_ts %0d error %.3f fp_index %0d pdoa %0d pdoa_truth %.9g cfo_ppm %0d acc %0d slips %0d peak %0d noise %0d latency %0d sigma %.6f fraction %.6f angle %.6f",
                    k, link_ppm(ANCHOR), path_delay[0], truth, r.rx_ts, error, r.fp_index[15:0],
                    $signed(r.pdoa[15:0]), (phase[1] - phase[0]) / 6.283185307179586,
                    $signed(r.cfo_ppm), r.acc_count[12:0], $signed(r.slips[15:0]), r.peak_amp,
                    r.noise, latency, noise_sigma, link_fraction(), link_angle[ANCHOR]));
  end
  dump_adc[TAG]  = 1'b0;
  adc_lines[TAG] = 1'b1;
  $display("target: %0d frames, %0d detected, %0d with SFD, %0d received", frames, detected,
           confirmed, received);
  $display("target: %0d received with RX_TS more than %.0f units from the truth%s", off_count,
           ts_tolerance, off_frames);
  foreach (lost_by[rule])
    $display("target: %0d lost by %s", lost_by[rule], rule);
  $display("target: after a lost frame %0d received and %0d lost", after_lost[1], after_lost[0]);
  if (length >= 0)
    $display("target: %0d received frames with a payload error reported", payload_errors);
endtask

// Failure event of a lost frame, by name
function automatic string rule_of(logic [31:0] events);
  if (events[NVU_EVT_SFDTO]) return "SFDTO";
  if (events[NVU_EVT_SFD_FAIL]) return "SFD_FAIL";
  if (events[NVU_EVT_PHR_ERR]) return "PHR_ERR";
  if (events[NVU_EVT_PTO]) return "PTO";
  if (events[NVU_EVT_FTO]) return "FTO";
  return "no end event";
endfunction

// ============================================================================
// Two-way ranging with the tag firmware as responder
// ============================================================================
task automatic test_twr();
  rx_result_t  reply_rx;
  longint      poll_rmarker;
  longint      reply_units;
  bit          responded;
  longint      t1;
  longint      t2;
  longint      t3;
  longint      t4;
  longint      round_trip;
  real         expected;
  real         one_way [2];
  real         air     [2];
  bit          responder_done = 1'b0;

  pick_shift();
  draw_antenna_delays();
  draw_channel(1, 0.0);
  for (int d = 0; d < 2; d++) check_time_base(d);
  configure(ANCHOR);
  configure(TAG);
  trace_channel("twr");
  reply_units = 128 * shr_samples() + 1024 * 2500 + 128 * $urandom_range(4000);

  // poll from the anchor, reply from the tag firmware
  start_rx(TAG);
  send_frame(ANCHOR, frame_lead(), poll_rmarker);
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
      // the reply's drift reference, known once the responder has planned it
      wait (device[1].fw.replies_planned > 0 || responder_done);
      if (device[1].fw.replies_planned > 0)
        set_frame_reference(TAG, longint'(device[1].fw.reply_dx_time));
    end
  join
  check_true("responder completed the exchange", responded);
  if (!responded) return;

  check_eq("reply TX_TS = DX_TIME + TX antenna delay", wrap(device[1].fw.reply_dx_time
           + ant_tx[TAG]), longint'(device[1].fw.reply_tx_ts));
  check_tx_port(TAG, longint'(device[1].fw.reply_dx_time), "reply");
  check_rx(ANCHOR, TAG, longint'(device[1].fw.reply_dx_time), reply_rx, "reply");

  // round trip from the four timestamps
  t1 = wrap(poll_rmarker + ant_tx[ANCHOR]);
  t2 = longint'(device[1].fw.reply_rx_ts);
  t3 = longint'(device[1].fw.reply_tx_ts);
  t4 = longint'(reply_rx.rx_ts);
  round_trip = signed_diff(t4, t1) - signed_diff(t3, t2);
  one_way[0] = time_diff(arrival(ANCHOR, poll_rmarker, 0), poll_rmarker)
               + real'(signed_diff(now_units(ANCHOR), now_units(TAG)));
  one_way[1] = time_diff(arrival(TAG, longint'(device[1].fw.reply_dx_time), 0),
                         longint'(device[1].fw.reply_dx_time))
               + real'(signed_diff(now_units(TAG), now_units(ANCHOR)));
  air[0] = one_way[0] - link_hw(ANCHOR);
  air[1] = one_way[1] - link_hw(TAG);

  // with ANT_DLY equal to the physical delays only the flight time remains
  expected = air[0] + air[1] + real'(hw_rx[ANCHOR] - ant_rx[ANCHOR] + hw_rx[TAG] - ant_rx[TAG]
                                     + hw_tx[ANCHOR] - ant_tx[ANCHOR] + hw_tx[TAG] - ant_tx[TAG]);
  check_count++;
  if (real'(round_trip) - expected > 256.0 || real'(round_trip) - expected < -256.0)
    fail("round trip against twice the time of flight", $sformatf("%.1f within 256 units",
         expected), $sformatf("%0d", round_trip));
  check_true("time of flight is the same both ways", air[0] - air[1] < 0.01
             && air[1] - air[0] < 0.01, $sformatf("%.3f %.3f", air[0], air[1]));

  // the tag's RX_TS of the poll against the truth at its antenna
  begin
    real truth;
    real error;
    truth = arrival(ANCHOR, poll_rmarker, 0) - real'(ant_rx[TAG]);
    error = real'(signed_diff(t2, longint'($floor(truth)))) - (truth - $floor(truth));
    check_count++;
    if (error > 128.0 || error < -128.0)
      fail("poll RX_TS at the responder against the true first path", "within 128 units",
           $sformatf("error %.1f", error));
  end
  trace($sformatf("#twr t1 %0d t2 %0d t3 %0d t4 %0d round %0d expected %.3f flight %.3f", t1, t2,
                  t3, t4, round_trip, expected, air[0]));
  $display("twr: round trip %0d units, twice the flight %.1f, error %.1f", round_trip, expected,
           real'(round_trip) - expected);
endtask

// ============================================================================
// SFD timeout expiring on the last SFD symbol
// ============================================================================
// The frame is repeated with the same relative schedule and no noise, so the
// detection-to-confirmation distance is the same in every run.
longint edge_shift = 0;

task automatic scheduled_frame(int sfdto, int irq_mode, output rx_result_t r,
                               output longint rmarker, output longint delta);
  longint base;
  longint rx_cycle;
  longint tx_first;
  int     detect_index;
  bit     seen;

  configure(TAG, 0, 0, sfdto, 0);
  base = 400;
  rx_cycle = sys_cycle[TAG] + base;
  tx_first = sys_cycle[ANCHOR] + base + 2 * acq_m * symbol() / 8 + 20;
  rmarker = wrap(128 * (8 * tx_first + 3) + 128 * shr_samples());
  set_frame_reference(ANCHOR, rmarker);
  edge_shift = rx_cycle;
  if (irq_mode) wr(TAG, NVU_REG_IRQ_EN, 32'(1 << NVU_EVT_DETECT));
  irq_rise[TAG].delete();
  fork
    begin
      wr(TAG, NVU_REG_DX_TIME_LO, 32'(rx_cycle * 1024));
      wr(TAG, NVU_REG_DX_TIME_HI, 32'((rx_cycle * 1024) >> 32));
      wr(TAG, NVU_REG_CTRL, 32'((1 << NVU_CTRL_COMMIT) | (1 << NVU_CTRL_RX_START)
                                | (1 << NVU_CTRL_DELAYED)));
    end
    begin
      wr(ANCHOR, NVU_REG_DX_TIME_LO, rmarker[31:0]);
      wr(ANCHOR, NVU_REG_DX_TIME_HI, {24'd0, rmarker[39:32]});
      wr(ANCHOR, NVU_REG_CTRL, 32'((1 << NVU_CTRL_COMMIT) | (1 << NVU_CTRL_TX_START)
                                   | (1 << NVU_CTRL_DELAYED)));
    end
  join
  check_true("schedule written ahead of the start", sys_cycle[TAG] < rx_cycle - 8,
             $sformatf("now %0d, start %0d", sys_cycle[TAG], rx_cycle));

  delta = -1;
  if (irq_mode) begin
    // DETECT raises irq, then only SFD may raise it again
    while (irq_rise[TAG].size() == 0 && sys_cycle[TAG] < rx_cycle + rx_limit()) @(posedge clk);
    detect_index = irq_rise[TAG].size();
    wr(TAG, NVU_REG_IRQ_EN, 32'(1 << NVU_EVT_SFD));
    while (irq_rise[TAG].size() == detect_index && sys_cycle[TAG] < rx_cycle + rx_limit())
      @(posedge clk);
    if (irq_rise[TAG].size() > detect_index)
      delta = irq_rise[TAG][detect_index] - irq_rise[TAG][0];
    wr(TAG, NVU_REG_IRQ_EN, 32'h3FFFF);
  end
  fork
    check_tx(ANCHOR, rmarker);
    collect_rx(TAG, rx_limit() + int'(base), r);
  join
  clear_events(ANCHOR);
endtask

task automatic test_sfdto_edge();
  rx_result_t r;
  longint     rmarker;
  longint     delta;
  longint     unused;
  longint     shift_one;
  logic [39:0] first_ts;

  noise_sigma = 0.0;
  pick_shift();
  draw_antenna_delays();
  draw_channel(1, 0.0);
  for (int d = 0; d < 2; d++) check_time_base(d);
  configure(ANCHOR);
  trace_channel("sfdto");

  // run 1: no SFD timeout, measure detection to confirmation
  scheduled_frame(0, 1, r, rmarker, delta);
  check_true("detection and SFD seen on irq", delta > 0, $sformatf("delta %0d", delta));
  check_rx(TAG, ANCHOR, rmarker, r, "sfdto measure");
  first_ts = r.rx_ts;
  shift_one = edge_shift;
  if (delta <= 0) return;
  trace($sformatf("#sfdto delta %0d", delta));
  $display("sfdto: detection to SFD confirmation %0d cycles", delta);

  // run 2: the timeout expires in the confirmation cycle, the SFD wins
  scheduled_frame(int'(delta), 0, r, rmarker, unused);
  check_true("SFD confirmed on the SFDTO expiry cycle wins",
             r.done && !r.events[NVU_EVT_SFDTO] && r.events[NVU_EVT_SFD],
             $sformatf("events 0x%0h", r.events));
  check_rx(TAG, ANCHOR, rmarker, r, "sfdto equal");
  check_eq("same schedule gives the same timestamp", wrap(longint'(first_ts)
           + 1024 * (edge_shift - shift_one)), longint'(r.rx_ts));

  // run 3: one cycle shorter, the timeout fails the reception
  scheduled_frame(int'(delta) - 1, 0, r, rmarker, unused);
  check_true("SFDTO one cycle before the confirmation fails the frame",
             !r.done && r.events[NVU_EVT_SFDTO] && !r.events[NVU_EVT_SFD]
             && r.frame[NVU_RES_FAILED] && !r.frame[NVU_RES_TS_VALID],
             $sformatf("events 0x%0h, RES_FRAME 0x%08h", r.events, r.frame));
endtask

// ============================================================================
// Last SFD symbol fails confirmation, then the auto re-arm receives
// ============================================================================
function automatic logic [31:0] flip_last(logic [31:0] table_words);
  logic [31:0] result;
  int          last;
  last = sfd_symbols() - 1;
  result = table_words;
  result[2*last+:2] = (table_words[2*last+:2] == NVU_TERN_POS) ? NVU_TERN_NEG : NVU_TERN_POS;
  return result;
endfunction

task automatic test_sfd_fail();
  rx_result_t  r;
  longint      rmarker;
  logic [31:0] before_frame;

  pick_shift();
  draw_antenna_delays();
  draw_channel(1, 0.0);
  configure(ANCHOR);
  configure(TAG, 1);
  trace_channel("sfd_fail");
  rd(TAG, NVU_REG_RES_FRAME, before_frame);

  // TX table differs from the receiver's in the last element
  set_tx_table(flip_last(rx_sfd_table));
  one_frame("sfd_fail", rx_limit(), r, rmarker);
  check_true("last SFD symbol mismatch raises SFD_FAIL",
             r.events[NVU_EVT_SFD_FAIL] && !r.events[NVU_EVT_RX_DONE] && !r.events[NVU_EVT_SFD],
             $sformatf("events 0x%0h", r.events));
  check_true("failed set without timestamps", r.frame[NVU_RES_FAILED]
             && !r.frame[NVU_RES_TS_VALID] && !r.frame[NVU_RES_IS_TX],
             $sformatf("RES_FRAME 0x%08h", r.frame));
  check_eq("one set opened by the cancelled frame", (before_frame[15:0] + 1) & 16'hFFFF,
           longint'(r.frame[15:0]));
  check_true("cancelled frame publishes no CIR", !r.events[NVU_EVT_CIR_PUB]
             && !r.events[NVU_EVT_TS_READY], $sformatf("events 0x%0h", r.events));
  begin
    bit seen;
    wait_events(TAG, 1 << NVU_EVT_REARM, 100, seen);
    check_true("receiver re-armed after SFD_FAIL", seen);
  end

  // the re-armed receiver takes the next good frame without a new start
  set_tx_table(rx_sfd_table);
  clear_events(TAG);
  send_frame(ANCHOR, frame_lead(), rmarker);
  fork
    check_tx(ANCHOR, rmarker);
    collect_rx(TAG, rx_limit(), r);
  join
  check_rx(TAG, ANCHOR, rmarker, r, "after re-arm");
endtask

// ============================================================================
// Auto re-arm after PTO, SFDTO and SFD_FAIL
// ============================================================================
task automatic test_rearm();
  rx_result_t  r;
  longint      rmarker;
  bit          seen;
  int          pto;
  int          sfdto;
  logic [31:0] count_before;
  logic [31:0] count_after;
  logic [31:0] set_before;
  logic [31:0] all_ones;

  psr = 128;
  mode_name = describe_mode();
  pick_shift();
  draw_antenna_delays();
  draw_channel(1, 0.0);
  pto   = 10 * acq_m * symbol() / 8;
  sfdto = int'(shr_samples() / 8) + 40 * symbol() / 8;
  configure(ANCHOR);
  configure(TAG, 1, pto, sfdto, 0);
  trace_channel("rearm");
  rd(TAG, NVU_REG_FRAME_CNT, count_before);
  rd(TAG, NVU_REG_RES_FRAME, set_before);

  // no frame: PTO and re-arm repeat
  start_rx(TAG);
  wait_events(TAG, 1 << NVU_EVT_PTO, pto + 200, seen);
  check_true("PTO without a preamble", seen);
  wait_events(TAG, 1 << NVU_EVT_REARM, 200, seen);
  check_true("re-arm after PTO", seen);
  check_true("afe_rx_en stays high through the re-arm", afe_rx_en[TAG] === 1'b1);

  // a frame whose SFD is all +1 never ends its preamble: SFDTO, re-arm
  all_ones = '0;
  for (int j = 0; j < sfd_symbols(); j++) all_ones[2*j+:2] = NVU_TERN_POS;
  set_tx_table(all_ones);
  clear_events(TAG);
  send_frame(ANCHOR, frame_lead(), rmarker);
  check_tx(ANCHOR, rmarker);
  wait_events(TAG, 1 << NVU_EVT_SFDTO, sfdto + pto + 2000, seen);
  check_true("SFDTO on a frame without an SFD", seen && events_of(TAG)[NVU_EVT_DETECT],
             $sformatf("events 0x%0h", events_of(TAG)));
  wait_events(TAG, 1 << NVU_EVT_REARM, 200, seen);
  check_true("re-arm after SFDTO", seen);

  // last SFD symbol wrong: SFD_FAIL, re-arm
  set_tx_table(flip_last(rx_sfd_table));
  clear_events(TAG);
  send_frame(ANCHOR, frame_lead(), rmarker);
  check_tx(ANCHOR, rmarker);
  wait_events(TAG, 1 << NVU_EVT_SFD_FAIL, pto + 3000, seen);
  check_true("SFD_FAIL on a wrong last SFD symbol", seen,
             $sformatf("events 0x%0h", events_of(TAG)));
  wait_events(TAG, 1 << NVU_EVT_REARM, 200, seen);
  check_true("re-arm after SFD_FAIL", seen);

  // good frame, received by the re-armed receiver
  set_tx_table(rx_sfd_table);
  clear_events(TAG);
  send_frame(ANCHOR, frame_lead(), rmarker);
  fork
    check_tx(ANCHOR, rmarker);
    begin
      wait_events(TAG, 1 << NVU_EVT_RX_DONE, rx_limit() + pto, seen);
      collect_rx(TAG, 10, r);
    end
  join
  check_rx(TAG, ANCHOR, rmarker, r, "rearm good frame");

  // every ended operation opened one set
  rd(TAG, NVU_REG_FRAME_CNT, count_after);
  check_eq("result sets opened equal operations ended", longint'(count_after - count_before),
           longint'((r.frame[15:0] - set_before[15:0]) & 16'hFFFF));
  check_true("several failures counted", count_after - count_before >= 4,
             $sformatf("%0d", count_after - count_before));
endtask

// ============================================================================
// Back-to-back frames with different delays
// ============================================================================
task automatic test_back_to_back();
  localparam int FRAMES = 3;
  rx_result_t r        [FRAMES];
  longint     rmarker  [FRAMES];
  real        delays   [FRAMES];
  int         gap;

  pick_shift();
  draw_antenna_delays();
  draw_channel(1, 0.0);
  for (int k = 0; k < FRAMES; k++) delays[k] = path_delay[0] + 3.37 * real'(k);
  configure(ANCHOR);
  configure(TAG);
  trace_channel("b2b");
  gap = 1500 + 2 * acq_m * symbol() / 8;

  fork
    // anchor: frames one gap apart, channel delay changed between them
    for (int k = 0; k < FRAMES; k++) begin
      path_delay[0] = delays[k];
      apply_channel(ANCHOR);
      send_frame(ANCHOR, (k == 0) ? frame_lead() : gap, rmarker[k]);
      trace($sformatf("#send b2b%0d %0d delay %.9g", k, rmarker[k], delays[k]));
      check_tx(ANCHOR, rmarker[k]);
      repeat (40) @(posedge clk);
    end

    // tag: re-arm at once, then read the published CIR of the last frame
    begin
      start_rx(TAG);
      for (int k = 0; k < FRAMES; k++) begin
        collect_rx(TAG, rx_limit() + gap, r[k]);
        clear_events(TAG);
        if (k < FRAMES - 1) start_rx(TAG);
        // Only the noise taps and the first-path window of both chains are read, because
        // the whole of both CIRs takes longer than the next frame needs to publish.
        if (r[k].done) begin
          logic [31:0] count_before;
          logic [31:0] count_after;
          int          first;
          first = noise_first_tap();
          rd(TAG, NVU_REG_FRAME_CNT, count_before);
          trace_cirs(TAG, $sformatf("b2b_%0d", k), peak_tap + 9 - first, first);
          rd(TAG, NVU_REG_FRAME_CNT, count_after);
          check_eq($sformatf("frame %0d: CIRs of both chains read before the next frame", k),
                   longint'(count_before), longint'(count_after));
          begin
            real saved;
            saved = path_delay[0];
            path_delay[0] = delays[k];
            check_cir_peak(chain, peak_tap + 9 - first, r[k], arrival(ANCHOR, rmarker[k], 0),
                           $sformatf("frame %0d", k), first);
            path_delay[0] = saved;
          end
        end
      end
    end
  join

  for (int k = 0; k < FRAMES; k++) begin
    path_delay[0] = delays[k];
    check_rx(TAG, ANCHOR, rmarker[k], r[k], $sformatf("b2b_%0d", k));
  end
endtask

// ============================================================================
// Host CIR reads during the next frame, with and without the results hold
// ============================================================================
task automatic test_cir_hold(bit hold);
  rx_result_t  r1;
  rx_result_t  r2;
  rx_result_t  r3;
  longint      rmarker;
  longint      rmarker3;
  logic [31:0] status;
  logic [31:0] drops_before;
  logic [31:0] drops_after;
  logic [31:0] frames_before;
  logic [31:0] frames_after;
  logic [31:0] value;
  logic [31:0] set_after;
  logic [39:0] ts_after;
  int          reads;
  int          read_tap  [$];
  int          read_part [$];
  int          read_word [$];
  int          tap;
  int          part;
  bit          switched;
  bit          finished;
  real         first_delay;
  longint      read_deadline;

  pick_shift();
  draw_antenna_delays();
  draw_channel(1, 0.0);
  first_delay = path_delay[0];
  configure(ANCHOR);
  configure(TAG);
  trace_channel("hold");

  // frame 1 and its CIR
  one_frame("hold1", rx_limit(), r1, rmarker);
  check_rx(TAG, ANCHOR, rmarker, r1, "frame 1");
  if (!r1.done) return;
  read_cir(TAG, 0, symbol(), 0);
  check_cir_peak(0, symbol(), r1, arrival(ANCHOR, rmarker, 0), "frame 1");
  clear_events(TAG);

  if (hold) begin
    wr(TAG, NVU_REG_HOLD, 32'h1);
    rd(TAG, NVU_REG_STATUS, status);
    check_true("STATUS.HELD after HOLD", status[NVU_STATUS_HELD], $sformatf("0x%08h", status));
  end
  rd(TAG, NVU_REG_DROP_CNT, drops_before);
  rd(TAG, NVU_REG_FRAME_CNT, frames_before);

  // frame 2 from a farther point, CIR read tap by tap while it runs
  path_delay[0] = first_delay + 6.5;
  apply_channel(ANCHOR);
  start_rx(TAG);
  send_frame(ANCHOR, frame_lead(), rmarker);
  fork
    check_tx(ANCHOR, rmarker);
    begin
      set_idle(TAG, 0, 8);
      read_deadline = abs_cycle + longint'(rx_limit());
      reads = 0;
      tap = 0;
      part = 0;
      switched = 1'b0;
      finished = 1'b0;
      while (!finished) begin
        logic signed [23:0] old_word;
        rd(TAG, (16'(NVU_WIN_CIR0) + 16'(8 * tap + 4 * part)), value);
        old_word = part ? cir_q[0][tap] : cir_i[0][tap];
        if (value[23:0] != old_word) begin
          switched = 1'b1;
          check_true("CIR under hold keeps the held frame", !hold,
                     $sformatf("tap %0d part %0d: 0x%06h, held 0x%06h", tap, part, value[23:0],
                               old_word));
        end
        read_tap.push_back(tap);
        read_part.push_back(part);
        read_word.push_back(int'($signed(value[23:0])));
        reads++;
        part = 1 - part;
        if (part == 0) tap = (tap + 1) % symbol();
        if (irq[TAG] === 1'b1) begin
          poll_events(TAG);
          finished = (events_of(TAG) & (32'(1 << NVU_EVT_RX_DONE) | EVT_RX_FAIL)) != 0;
        end
        if (abs_cycle > read_deadline) finished = 1'b1;
      end
      set_idle(TAG, 3, 8);
      collect_rx(TAG, 10, r2);
    end
  join
  check_true("CIR reads made during frame 2", reads > 100, $sformatf("%0d", reads));
  rd(TAG, NVU_REG_DROP_CNT, drops_after);
  rd(TAG, NVU_REG_FRAME_CNT, frames_after);
  check_eq("FRAME_CNT counts frame 2", longint'(frames_before + 1), longint'(frames_after));

  if (hold) begin
    // results and CIR stay those of frame 1
    check_true("held frame 2 ends", r2.events[NVU_EVT_DROPPED] && !r2.events[NVU_EVT_CIR_PUB]
               && !r2.events[NVU_EVT_TS_READY], $sformatf("events 0x%0h", r2.events));
    check_eq("DROP_CNT after a held frame", longint'(drops_before[15:0] + 1),
             longint'(drops_after[15:0]));
    check_eq("RES_FRAME kept under hold", longint'(r1.frame), longint'(r2.frame));
    check_eq("RX_TS kept under hold", longint'(r1.rx_ts), longint'(r2.rx_ts));
    check_eq("RMARKER kept under hold", longint'(r1.rmarker), longint'(r2.rmarker));
    check_eq("FP_INDEX kept under hold", longint'(r1.fp_index), longint'(r2.fp_index));
    read_cir(TAG, 0, symbol(), 1);
    for (int k = 0; k < symbol(); k++) begin
      check_count++;
      if (cir_i[1][k] != cir_i[0][k] || cir_q[1][k] != cir_q[0][k]) begin
        fail("published CIR after a held frame", $sformatf("tap %0d of frame 1", k), "changed");
        break;
      end
    end

    // released: the next frame publishes and fills a new set
    wr(TAG, NVU_REG_HOLD, 32'h0);
    clear_events(TAG);
    one_frame("hold3", rx_limit(), r3, rmarker3);
    check_rx(TAG, ANCHOR, rmarker3, r3, "frame 3 after the hold");
    check_eq("set number after the hold", longint'((r1.frame[15:0] + 1) & 16'hFFFF),
             longint'(r3.frame[15:0]));
    read_cir(TAG, 0, symbol(), 1);
    check_cir_peak(1, symbol(), r3, arrival(ANCHOR, rmarker3, 0), "frame 3");
  end else begin
    // frame 2 publishes, so the reads end on its CIR
    check_rx(TAG, ANCHOR, rmarker, r2, "frame 2");
    check_true("frame 2 published its CIR", r2.events[NVU_EVT_CIR_PUB],
               $sformatf("events 0x%0h", r2.events));
    check_eq("DROP_CNT without hold", longint'(drops_before[15:0]), longint'(drops_after[15:0]));
    read_cir(TAG, 0, symbol(), 1);
    check_cir_peak(1, symbol(), r2, arrival(ANCHOR, rmarker, 0), "frame 2");

    // each live read is frame 1 or frame 2, and frame 1 never returns
    switched = 1'b0;
    for (int i = 0; i < reads; i++) begin
      int old_word;
      int new_word;
      old_word = int'(read_part[i] ? cir_q[0][read_tap[i]] : cir_i[0][read_tap[i]]);
      new_word = int'(read_part[i] ? cir_q[1][read_tap[i]] : cir_i[1][read_tap[i]]);
      check_count++;
      if (read_word[i] != old_word && read_word[i] != new_word) begin
        fail("live CIR read is one frame's tap", $sformatf("%0d or %0d", old_word, new_word),
             $sformatf("%0d (read %0d, tap %0d)", read_word[i], i, read_tap[i]));
        break;
      end
      if (read_word[i] == new_word && new_word != old_word) switched = 1'b1;
      if (switched && read_word[i] == old_word && new_word != old_word) begin
        fail("live CIR reads switch once to the new frame", "frame 2 tap",
             $sformatf("frame 1 tap at read %0d", i));
        break;
      end
    end
    check_true("live reads saw the switch to frame 2", switched);
    rd(TAG, NVU_REG_RES_FRAME, set_after);
    rd_time(TAG, NVU_REG_RX_TS_LO, ts_after);
    check_eq("set number advanced by frame 2", longint'((r1.frame[15:0] + 1) & 16'hFFFF),
             longint'(set_after[15:0]));
  end
endtask

// ============================================================================
// Reset of the tag in mid-frame, and accesses around its release
// ============================================================================
task automatic test_reset_mid();
  rx_result_t  r;
  longint      rmarker;
  logic [31:0] value;
  logic        err;
  bit          seen;
  longint      release_cycle;

  pick_shift();
  draw_antenna_delays();
  draw_channel(1, 0.0);
  configure(ANCHOR);
  configure(TAG);
  trace_channel("reset");

  // reset the tag while it tracks the preamble
  start_rx(TAG);
  send_frame(ANCHOR, frame_lead(), rmarker);
  wait_events(TAG, 1 << NVU_EVT_DETECT, rx_limit(), seen);
  check_true("tag detects before the reset", seen);
  repeat ($urandom_range(200, 20)) @(posedge clk);
  @(negedge clk);
  rst_n[TAG] = 1'b0;
  set_idle(TAG, 0, 64);

  // a read started in reset is held and completes after the release
  fork
    device[1].fw.host.apb_read(NVU_REG_ID, value, err);
    begin
      repeat ($urandom_range(10, 3)) @(posedge clk);
      @(negedge clk);
      rst_n[TAG] = 1'b1;
      release_cycle = abs_cycle;
    end
  join
  check_eq("ID read held through reset", longint'(NVU_ID_VALUE), longint'(value));
  check_true("held read completes after the release", !err
             && device[1].fw.host.done_cycle >= release_cycle + 2,
             $sformatf("done %0d release %0d err %0d", device[1].fw.host.done_cycle,
                       release_cycle, err));
  check_tx(ANCHOR, rmarker);

  // register contents after reset
  rd(TAG, NVU_REG_STATUS, value);
  check_eq("STATUS after reset", 0, longint'(value));
  rd(TAG, NVU_REG_MODE, value);
  check_eq("MODE after reset", 0, longint'(value));
  rd(TAG, NVU_REG_RES_FRAME, value);
  check_eq("RES_FRAME after reset", 0, longint'(value));
  rd(TAG, NVU_WIN_CIR0, value);
  check_eq("CIR window before any publication", 0, longint'(value));
  check_time_base(TAG);

  // second reset, with a read whose setup phase is the first cycle after it.
  // The host model drives its setup phase one cycle after the call, so the
  // call is made at the first rising edge after the release.
  @(negedge clk);
  rst_n[TAG] = 1'b0;
  repeat ($urandom_range(6, 2)) @(posedge clk);
  @(negedge clk);
  rst_n[TAG] = 1'b1;
  @(posedge clk);
  set_idle(TAG, 0, 8);
  device[1].fw.host.apb_read(NVU_REG_SYS_TIME_LO, value, err);
  check_eq("setup phase of the read in the first cycle after reset", 0, last_lo_setup[TAG]);
  check_eq("SYS_TIME_LO read set up in the first cycle after reset", 0, longint'(value));
  check_eq("no wait state in the first cycle after reset", 0,
           longint'(device[1].fw.host.last_waits));
  check_true("no error in the first cycle after reset", !err);
  set_idle(TAG, 3, 8);

  // the tag works again under a new configuration and time base
  configure(TAG);
  check_time_base(TAG);
  clear_events(ANCHOR);
  one_frame("after reset", rx_limit(), r, rmarker);
  check_rx(TAG, ANCHOR, rmarker, r, "frame after reset");
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic run_test(string name);
  case (name)
    "wrap":       test_wrap();
    "target":     test_target();
    "frame":      test_frame();
    "twr":        test_twr();
    "sfdto_edge": test_sfdto_edge();
    "sfd_fail":   test_sfd_fail();
    "rearm":      test_rearm();
    "back2back":  test_back_to_back();
    "cir_hold":   test_cir_hold(1'b1);
    "cir_live":   test_cir_hold(1'b0);
    "reset_mid":  test_reset_mid();
    "sweep":      test_sweep();
    "slip_edge":  test_slip_edge();
    "slip_pairs": test_slip_pairs();
    "sts_phase":  test_sts_phase();
    "half":       test_half_sample();
    "twr_angle":  test_twr_angle();
    "sfd_clean":  test_sfd_clean();
    "sfd_burst":  test_sfd_burst();
    "sfd_last":   test_sfd_last();
    "sfd_clean_traced": test_sfd_clean_traced();
    "sfd_burst_traced": test_sfd_burst_traced();
    "decoy":      test_decoy();
    "decoy_pto":  test_decoy_timeout();
    "pto_next":   test_pto_next();
    "sfd_guard":  test_sfd_guard();
    "sfd_halfturn": test_sfd_halfturn();
    "abort_sweep": test_abort_sweep();
    "restart_expiry": test_restart_expiry();
    "loop_gains":   test_loop_gains();
    "paths_fixed":  test_paths_fixed();
    "paths_random": test_paths_random();
    "payload_mix": test_payload_mix();
    "marker_slip": test_marker_slip();
    "loop_gears": test_loop_gears();
    default:      run_data_test(name);
  endcase
endtask
