// ============================================================================
// nvu_tb_e2e_expiry.sv : timeouts at sequencer phase edges
// ============================================================================

// ============================================================================
// Shared steps
// ============================================================================
// Expiry cycle of a timer loaded for the hunting start seq_rx_start in cycle
// start, which is H0 + value with H0 = start + 1
function automatic longint expiry_cycle(longint start, int value);
  return start + 1 + longint'(value);
endfunction

// First seq_rx_start of the tag at or after entry first of its list
function automatic longint start_after(int first);
  return (seq_start_at[TAG].size() > first) ? seq_start_at[TAG][first] : -1;
endfunction

// A failed reception by the timer of event evt, with its failure outputs in
// the cycle after the expiry, the failed set and the receiver idle
task automatic check_expired(string label, int evt, longint expiry, bit seen);
  logic [31:0] frame;
  repeat (40) @(posedge clk);
  poll_events(TAG);
  rd(TAG, NVU_REG_RES_FRAME, frame);
  check_true({label, ": failed by its timer with the failed set"},
             seen && events_of(TAG)[evt] && !events_of(TAG)[NVU_EVT_RX_DONE]
             && frame[NVU_RES_FAILED] && !frame[NVU_RES_TS_VALID],
             $sformatf("events 0x%0h, RES_FRAME 0x%08h", events_of(TAG), frame));
  check_true({label, ": failure outputs in the cycle after the expiry"},
             seq_end_at[TAG] == expiry + 1 && seq_end_failed[TAG] && seq_end_evt[TAG][evt],
             $sformatf("expiry in cycle %0d, frame end in %0d, event 0x%0h", expiry,
                       seq_end_at[TAG], seq_end_evt[TAG]));
  check_true({label, ": afe_rx_en low after the failure"}, afe_rx_en[TAG] === 1'b0);
  trace($sformatf("#rx %s device %0d src %0d done 0 events %0d failed 1", label, TAG, ANCHOR,
                  events_of(TAG)));
endtask

// ============================================================================
// PTO and FTO across the restart after an abandon
// ============================================================================
// Noise alone at CFAR 1/16 detects within a few rounds, and a detection check
// with FACTOR 31.9 over four symbols abandons every such detection, so the
// hunt restarts again and again. The tag is reset before every reception and
// its noise is moved with the release, and with back-to-back APB transfers
// every reception then sees the same noise from its start and restarts in the
// same cycle. A reception without timeouts gives the seq_rx_start of the
// first restart (Y+1), and PTO and then FTO expire from Y-2 to Y+4. Each
// reception must fail by its timer as in check_expired, and an expiry must
// fall in the cycle of a restart's seq_rx_start for each timer.
localparam logic [31:0] EXPIRY_DET_CFG = 32'h0000_04FF;

longint expiry_noise_release = -1;

task automatic expiry_start(string label, int pto, int fto, output longint start);
  int first;

  @(negedge clk);
  rst_n[TAG] = 1'b0;
  repeat (4) @(posedge clk);
  @(negedge clk);
  if (expiry_noise_release >= 0)
    air[0].chan.shift_noise(longint'(abs_cycle) - expiry_noise_release);
  expiry_noise_release = longint'(abs_cycle);
  rst_n[TAG] = 1'b1;
  wait (sys_cycle[TAG] == 0);

  configure(TAG, 0, pto, 0, fto);
  wr(TAG, NVU_REG_DET_CFG, EXPIRY_DET_CFG);
  wr(TAG, NVU_REG_CTRL, 32'(1 << NVU_CTRL_COMMIT));
  clear_events(TAG);
  first = seq_start_at[TAG].size();
  start_rx(TAG);
  while (seq_start_at[TAG].size() == first) @(posedge clk);
  start = seq_start_at[TAG][first];
  trace($sformatf("#expiry %s pto %0d fto %0d start %0d", label, pto, fto, start));
endtask

task automatic test_restart_expiry();
  longint start;
  longint restart;
  longint deadline;
  int     first;
  int     hits [2] = '{0, 0};
  int     events_of_timer [2] = '{NVU_EVT_PTO, NVU_EVT_FTO};
  string  names [2] = '{"pto", "fto"};

  set_idle(TAG, 0, 8);
  acq_cfar = 1;
  draw_antenna_delays();
  draw_channel(1, 0.0);
  trace_channel("restart_expiry");

  // reference reception, PTO and FTO off
  first = seq_start_at[TAG].size();
  expiry_start("reference", 0, 0, start);
  deadline = longint'(abs_cycle) + 20000;
  while (seq_start_at[TAG].size() < first + 2 && longint'(abs_cycle) < deadline)
    @(posedge clk);
  restart = start_after(first + 1);
  wr(TAG, NVU_REG_CTRL, 32'(1 << NVU_CTRL_ABORT));
  repeat (20) @(posedge clk);
  check_true("noise detections are abandoned and the hunt restarts", restart > start + 8,
             $sformatf("operation start in cycle %0d, restart in %0d, events 0x%0h", start,
                       restart, events_of(TAG)));
  if (restart <= start + 8) return;
  $display("restart_expiry: restart seq_rx_start %0d cycles after the operation's",
           restart - start);

  for (int timer = 0; timer < 2; timer++)
    for (int k = -3; k <= 3; k++) begin
      string  label;
      int     value;
      longint expiry;
      bit     seen;
      label = $sformatf("%s%0d", names[timer], k);
      value = int'(restart - start) + k - 1;
      first = seq_start_at[TAG].size();
      expiry_start(label, (timer == 0) ? value : 0, (timer == 1) ? value : 0, expiry);
      expiry = expiry_cycle(expiry, value);
      wait_events(TAG, EVT_RX_FAIL | (1 << NVU_EVT_RX_DONE), value + 400, seen);
      check_expired(label, events_of_timer[timer], expiry, seen);
      for (int i = first + 1; i < seq_start_at[TAG].size(); i++)
        if (seq_start_at[TAG][i] == expiry) hits[timer]++;
      $display("%s: expiry %0d cycles after the restart's seq_rx_start, events 0x%0h", label,
               k, events_of(TAG));
      clear_events(TAG);
    end

  for (int timer = 0; timer < 2; timer++)
    check_true($sformatf("%s: an expiry in the cycle of a restart's seq_rx_start", names[timer]),
               hits[timer] > 0, "no reception restarted in its expiry cycle");
endtask

// ============================================================================
// FTO at the end of the STS
// ============================================================================
// A frame with one STS segment and a payload, sent with back-to-back APB
// transfers and a fixed TX lane, so that every frame ends its STS in the same
// cycle counted from the tag's seq_rx_start. A reference frame without FTO
// gives the cycle of sts_done, and FTO then expires from four cycles before
// it to two after it. Each frame must fail by FTO as in check_expired, one
// expiry must fall in the cycle before sts_done, and a frame without FTO must
// be received with its payload and STS afterwards.
task automatic fixed_frame(output longint rmarker);
  logic [31:0] low;
  logic [31:0] high;
  rd(ANCHOR, NVU_REG_SYS_TIME_LO, low);
  rd(ANCHOR, NVU_REG_SYS_TIME_HI, high);
  rmarker = wrap(longint'({high[7:0], low}) + 1024 * longint'(data_lead())
                 + 128 * shr_samples());
  send_frame_at(ANCHOR, rmarker);
endtask

task automatic fixed_rx(string label, int fto, output longint start, output longint rmarker);
  int first;
  configure_data(TAG, 0, 0, 0, fto);
  first = seq_start_at[TAG].size();
  start_rx(TAG);
  fixed_frame(rmarker);
  while (seq_start_at[TAG].size() == first) @(posedge clk);
  start = seq_start_at[TAG][first];
  trace($sformatf("#send %s %0d", label, rmarker));
endtask

task automatic test_sts_fto_edge();
  data_result_t r;
  longint       rmarker;
  longint       start;
  longint       done_offset;
  int           hits;

  set_idle(ANCHOR, 0, 8);
  set_idle(TAG, 0, 8);
  data_setup("sts_fto_edge");
  set_offset(0.0);

  // reference frame
  sts_done_at[TAG] = -1;
  fixed_rx("fto_reference", 0, start, rmarker);
  fork
    check_data_tx(ANCHOR, rmarker, "fto_reference");
    collect_data(TAG, data_limit(), r);
  join
  trace_rx(TAG, r, "fto_reference");
  check_rx_ts(r, rmarker, "fto_reference");
  check_data_rx(r, "fto_reference");
  check_sts_rx(ANCHOR, rmarker, r, "fto_reference");
  check_true("fto_reference: sts_done seen", sts_done_at[TAG] > start,
             $sformatf("start %0d, sts_done %0d", start, sts_done_at[TAG]));
  if (sts_done_at[TAG] <= start) return;
  done_offset = sts_done_at[TAG] - start;
  clear_events(TAG);
  $display("sts_fto_edge: sts_done %0d cycles after seq_rx_start", done_offset);

  hits = 0;
  for (int k = -4; k <= 2; k++) begin
    string  label;
    int     fto;
    longint expiry;
    bit     seen;
    label = $sformatf("fto%0d", k);
    fto = int'(done_offset) + k - 1;
    sts_done_at[TAG] = -1;
    fixed_rx(label, fto, start, rmarker);
    expiry = expiry_cycle(start, fto);
    fork
      check_data_tx(ANCHOR, rmarker, label);
      wait_events(TAG, EVT_DATA_END, data_limit(), seen);
    join
    check_expired(label, NVU_EVT_FTO, expiry, seen);
    if (expiry == start + done_offset - 1) hits++;
    check_true({label, ": sts_done only before the failure"},
               sts_done_at[TAG] < 0 || sts_done_at[TAG] <= expiry,
               $sformatf("expiry %0d, sts_done %0d", expiry, sts_done_at[TAG]));
    if (k >= 0)
      check_true({label, ": sts_done in the cycle of the reference"},
                 sts_done_at[TAG] == start + done_offset,
                 $sformatf("expected %0d, seen %0d", start + done_offset, sts_done_at[TAG]));
    $display("%s: FTO %0d, expiry %0d cycles from sts_done, events 0x%0h", label, fto, k,
             events_of(TAG));
    clear_events(ANCHOR);
    clear_events(TAG);
    repeat (400) @(posedge clk);
  end
  check_true("an expiry in the cycle before sts_done", hits == 1, $sformatf("%0d", hits));

  // a frame without FTO after the sweep
  fixed_rx("fto_after", 0, start, rmarker);
  fork
    check_data_tx(ANCHOR, rmarker, "fto_after");
    collect_data(TAG, data_limit(), r);
  join
  trace_rx(TAG, r, "fto_after");
  check_rx_ts(r, rmarker, "fto_after");
  check_data_rx(r, "fto_after");
  check_sts_rx(ANCHOR, rmarker, r, "fto_after");
endtask
