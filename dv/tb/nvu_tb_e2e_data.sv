// ============================================================================
// nvu_tb_e2e_data.sv : STS and data-path tests for nvu_tb_e2e
// ============================================================================
// Included in the test class of nvu_tb_e2e after nvu_tb_e2e_tests.sv.

localparam int STS_SEGMENT_SAMPLES = NVU_STS_GAP + NVU_STS_ACTIVE;
localparam int PHR_SAMPLES         = 38 * 64;
localparam int TS_READY_BUDGET     = 2496;
localparam int EVT_DATA_END        = (1 << NVU_EVT_RX_DONE) | (1 << NVU_EVT_PHR_ERR)
                                   | (1 << NVU_EVT_PAY_ERR) | EVT_RX_FAIL;

// ============================================================================
// Frame settings
// ============================================================================
int           sts_segs       = 0;
int           rate_high      = 0;
int           payload_len    = -1;
byte unsigned payload        [$];
logic [127:0] sts_key        [2];
logic [127:0] sts_iv         [2];
logic [31:0]  sts_frame      [2] = '{0, 0};
int           worst_latency  = -1;

function automatic int sts_samples();
  return (sts_segs == 0) ? 0 : sts_segs * STS_SEGMENT_SAMPLES + NVU_STS_GAP;
endfunction

function automatic int sts_code();
  return (sts_segs == 4) ? 3 : sts_segs;
endfunction

function automatic int payload_symbols(int length);
  int data_symbols;
  int blocks;
  data_symbols = (8 * (length + 2) + 5) / 6;
  blocks = (data_symbols + 54) / 55;
  return 6 * (data_symbols + 8 * blocks) + 6;
endfunction

function automatic int data_symbol_samples();
  return rate_high ? 16 : 64;
endfunction

function automatic longint data_samples();
  if (payload_len < 0) return 0;
  return PHR_SAMPLES + longint'(payload_symbols(payload_len)) * data_symbol_samples();
endfunction

// Samples from the RMARKER to the end of the frame
function automatic longint tail_samples();
  return sts_samples() + data_samples();
endfunction

function automatic int data_lead();
  return frame_lead();
endfunction

function automatic int data_limit();
  return frame_lead() + int'((shr_samples() + tail_samples()) / 8) + 6000;
endfunction

function automatic string data_mode();
  return $sformatf("%s sts %0d rate %0d len %0d", describe_mode(), sts_segs,
                   rate_high ? 272 : 68, payload_len);
endfunction

function automatic void draw_payload(int length);
  payload_len = length;
  payload.delete();
  for (int i = 0; i < length; i++) payload.push_back(byte'($urandom_range(255)));
endfunction

function automatic void draw_keys();
  sts_key[ANCHOR] = {$urandom(), $urandom(), $urandom(), $urandom()};
  sts_iv[ANCHOR]  = {$urandom(), $urandom(), $urandom(), $urandom()};
  sts_key[TAG]    = sts_key[ANCHOR];
  sts_iv[TAG]     = sts_iv[ANCHOR];
  sts_frame[ANCHOR] = $urandom();
  sts_frame[TAG]    = sts_frame[ANCHOR];
endfunction

function automatic string payload_hex();
  string text;
  text = "";
  foreach (payload[i]) text = {text, $sformatf("%02x", payload[i])};
  return (text == "") ? "-" : text;
endfunction

// ============================================================================
// Configuration
// ============================================================================
function automatic logic [31:0] mode_word(int rearm);
  return 32'((prf << NVU_MODE_PRF) | (code_len << NVU_MODE_CODE_LEN)
             | (sfd_len << NVU_MODE_SFD_LEN) | (sts_code() << NVU_MODE_STS_LSB)
             | (rate_high << NVU_MODE_RATE) | ((payload_len >= 0) << NVU_MODE_PAYLOAD)
             | (rearm << NVU_MODE_REARM) | (chain << NVU_MODE_CHAIN));
endfunction

task automatic write_keys(int d);
  for (int w = 0; w < 4; w++) begin
    wr(d, NVU_REG_STS_KEY0 + 16'(4 * w), sts_key[d][32*w+:32]);
    wr(d, NVU_REG_STS_IV0 + 16'(4 * w), sts_iv[d][32*w+:32]);
  end
endtask

task automatic configure_data(int d, int rearm = 0, int pto = 0, int sfdto = 0, int fto = 0);
  configure(d, rearm, pto, sfdto, fto);
  write_keys(d);
  wr(d, NVU_REG_MODE, mode_word(rearm));
  wr(d, NVU_REG_STS_FRAME, sts_frame[d]);
  wr(d, NVU_REG_TX_LEN, 32'((payload_len < 0) ? 0 : payload_len));
  wr(d, NVU_REG_CTRL, 32'(1 << NVU_CTRL_COMMIT));
  clear_events(d);
endtask

task automatic load_payload(int d);
  for (int w = 0; w < (payload_len + 3) / 4; w++) begin
    logic [31:0] word;
    word = '0;
    for (int b = 0; b < 4; b++)
      if (4 * w + b < payload_len) word[8*b+:8] = payload[4*w+b];
    wr(d, NVU_WIN_TX_BUF + 16'(4 * w), word);
  end
endtask

task automatic set_frame_counter(int d, logic [31:0] value);
  sts_frame[d] = value;
  wr(d, NVU_REG_STS_FRAME, value);
  wr(d, NVU_REG_CTRL, 32'(1 << NVU_CTRL_COMMIT));
endtask

// ============================================================================
// Frame trace
// ============================================================================
function automatic void trace_tx(int d, longint rmarker, string label);
  trace($sformatf("#data tx %s dev %0d dump %0d rmarker %0d prf %0d lc %0d code %064h psr %0d sfdlen %0d sfd %08h sts %0d key %032h iv %032h frame %0d rate %0d len %0d payload %s",
                  label, d, pulse_dump[d], rmarker / 128, prf, lc(), code_words, psr,
                  sfd_symbols(),
                  (d == ANCHOR) ? tx_sfd_table : rx_sfd_table, sts_segs, sts_key[d], sts_iv[d],
                  sts_frame[d], rate_high, payload_len, payload_hex()));
endfunction

// ============================================================================
// Transmit side
// ============================================================================
// TX_DONE, TX_TS, RES_FRAME and the enable span of one frame with STS and data
task automatic check_data_tx(int d, longint rmarker, string label);
  bit          seen;
  logic [39:0] tx_ts;
  logic [31:0] frame;
  longint      first;
  longint      last;

  trace_tx(d, rmarker, label);
  wait_events(d, (1 << NVU_EVT_TX_DONE) | (1 << NVU_EVT_LATE), data_limit(), seen);
  check_true({label, ": TX_DONE"}, seen && events_of(d)[NVU_EVT_TX_DONE],
             $sformatf("events 0x%0h", events_of(d)));
  events[d] &= ~((32'h1 << NVU_EVT_TX_DONE) | (32'h1 << NVU_EVT_LATE));
  if (!seen) return;
  rd(d, NVU_REG_RES_FRAME, frame);
  rd_time(d, NVU_REG_TX_TS_LO, tx_ts);
  check_eq({label, ": TX_TS = DX_TIME + TX antenna delay"}, wrap(rmarker + ant_tx[d]),
           longint'(tx_ts));
  check_true({label, ": RES_FRAME of a TX"}, frame[NVU_RES_IS_TX] && frame[NVU_RES_TS_VALID]
             && !frame[NVU_RES_FAILED], $sformatf("0x%08h", frame));

  first = rmarker / 128 - shr_samples();
  last  = rmarker / 128 + tail_samples() - 1;
  check_eq({label, ": afe_tx_en rise at the first preamble cycle"}, first / 8, tx_en_rise[d]);
  check_eq({label, ": afe_tx_en fall after the last frame sample"}, last / 8, tx_en_fall[d]);
endtask

// ============================================================================
// Receive side
// ============================================================================
typedef struct {
  bit          done;
  logic [31:0] events;
  logic [31:0] frame;
  logic [39:0] rx_ts;
  logic [39:0] rmarker;
  logic [39:0] sts_ts;
  logic [31:0] fp_index;
  logic [31:0] sts_fp_index;
  logic [31:0] rx_info;
  logic [31:0] cir_stat;
  logic [31:0] slips;
  longint      ts_ready_cycle;
  byte unsigned octets [$];
} data_result_t;

// Waits for the end of a reception with only TS_READY on irq, so the cycle of
// the irq rise is the TS_READY cycle plus the fixed interrupt latency.
task automatic collect_data(int d, int limit, output data_result_t r, input int octets = -1);
  longint deadline;
  int     rises;
  logic [31:0] value [2];

  r.ts_ready_cycle = -1;
  rises = irq_rise[d].size();
  wr(d, NVU_REG_IRQ_EN, 32'(1 << NVU_EVT_TS_READY));
  deadline = longint'(abs_cycle) + limit;
  while ((events[d] & EVT_DATA_END) == 0 && longint'(abs_cycle) < deadline) begin
    poll_events(d);
    if (r.ts_ready_cycle < 0 && irq_rise[d].size() > rises && events[d][NVU_EVT_TS_READY])
      r.ts_ready_cycle = irq_rise[d][rises];
    repeat (12) @(posedge clk);
  end
  if (r.ts_ready_cycle < 0 && irq_rise[d].size() > rises && events[d][NVU_EVT_TS_READY])
    r.ts_ready_cycle = irq_rise[d][rises];

  // late events of the same frame
  repeat (60) @(posedge clk);
  poll_events(d);
  wr(d, NVU_REG_IRQ_EN, 32'h3FFFF);
  r.done   = events[d][NVU_EVT_RX_DONE];
  r.events = events[d];
  rd(d, NVU_REG_RES_FRAME, r.frame);
  rd_time(d, NVU_REG_RX_TS_LO, r.rx_ts);
  rd_time(d, NVU_REG_RMARKER_LO, r.rmarker);
  rd_time(d, NVU_REG_STS_TS_LO, r.sts_ts);
  rd(d, NVU_REG_FP_INDEX, r.fp_index);
  rd(d, NVU_REG_STS_FP_INDEX, r.sts_fp_index);
  rd(d, NVU_REG_RX_INFO, r.rx_info);
  rd(d, NVU_REG_CIR_STAT, r.cir_stat);
  rd(d, NVU_REG_SLIPS, r.slips);
  read_rx_buffer(d, (octets >= 0) ? octets : ((payload_len > 0) ? payload_len : 0), r.octets);
endtask

task automatic read_rx_buffer(int d, int count, output byte unsigned octets [$]);
  logic [31:0] word;
  octets.delete();
  for (int w = 0; w < (count + 3) / 4; w++) begin
    rd(d, NVU_WIN_RX_BUF + 16'(4 * w), word);
    for (int b = 0; b < 4; b++) if (4 * w + b < count) octets.push_back(word[8*b+:8]);
  end
endtask

function automatic void trace_rx(int d, data_result_t r, string label);
  string text;
  text = "";
  foreach (r.octets[i]) text = {text, $sformatf("%02x", r.octets[i])};
  trace($sformatf("#data rx %s dev %0d done %0d events %0h frame %08h rx_info %08h cir_stat %08h fp %0d sts_fp %0d slips %0d ts_ready %0d octets %s",
                  label, d, r.done, r.events, r.frame, r.rx_info, r.cir_stat, r.fp_index[15:0],
                  r.sts_fp_index[15:0], $signed(r.slips[15:0]), r.ts_ready_cycle,
                  (text == "") ? "-" : text));
endfunction

// Received payload, PHR fields and statuses of a good frame
function automatic void check_data_rx(data_result_t r, string label);
  check_true({label, ": RX_DONE"}, r.done, $sformatf("events 0x%0h", r.events));
  check_true({label, ": no PHR or payload error"},
             !r.events[NVU_EVT_PHR_ERR] && !r.events[NVU_EVT_PAY_ERR],
             $sformatf("events 0x%0h", r.events));
  check_true({label, ": RES_FRAME of a good RX"}, !r.frame[NVU_RES_IS_TX]
             && r.frame[NVU_RES_TS_VALID] && !r.frame[NVU_RES_FAILED],
             $sformatf("0x%08h", r.frame));
  if (payload_len < 0) begin
    check_true({label, ": no PHR without payload"}, !r.rx_info[17],
               $sformatf("RX_INFO 0x%08h", r.rx_info));
    return;
  end
  check_true({label, ": RX_INFO PHR valid"}, r.rx_info[17], $sformatf("0x%08h", r.rx_info));
  check_eq({label, ": RX_INFO length"}, payload_len, longint'(r.rx_info[9:0]));
  check_eq({label, ": RX_INFO rate"}, rate_high, longint'(r.rx_info[16]));
  check_octets(r.octets, label);
endfunction

function automatic void check_octets(byte unsigned octets [$], string label);
  int wrong;
  int first_wrong;
  wrong = 0;
  first_wrong = -1;
  check_eq({label, ": octets read back"}, payload_len, octets.size());
  foreach (payload[i])
    if (i >= octets.size() || octets[i] != payload[i]) begin
      if (first_wrong < 0) first_wrong = i;
      wrong++;
    end
  check_count++;
  if (wrong != 0)
    fail({label, ": RX buffer against the sent payload"}, "every octet equal",
         $sformatf("%0d of %0d differ, first at %0d (0x%02h, sent 0x%02h)", wrong, payload_len,
                   first_wrong, (first_wrong < octets.size()) ? octets[first_wrong] : 0,
                   payload[first_wrong]));
endfunction

// STS result of an honest frame, and the TS_READY latency
function automatic void check_sts_rx(int src, longint tx_rmarker, data_result_t r,
                                     string label);
  real    last_arrival;
  longint last_cycle;
  longint latency;
  int     margin;
  int     difference;

  if (sts_segs == 0) begin
    check_true({label, ": no STS result without STS"}, !r.frame[NVU_RES_STS_VALID]
               && !r.frame[NVU_RES_ATTACK], $sformatf("0x%08h", r.frame));
    return;
  end
  check_true({label, ": STS_VALID and no ATTACK"}, r.frame[NVU_RES_STS_VALID]
             && !r.frame[NVU_RES_ATTACK] && !r.events[NVU_EVT_ATTACK],
             $sformatf("RES_FRAME 0x%08h, events 0x%0h", r.frame, r.events));

  // both first paths within the default margin of each other
  margin = 2 * 128;
  difference = int'($signed(r.sts_fp_index[15:0])) - int'($signed(r.fp_index[15:0]));
  check_true({label, ": STS first path agrees with the preamble's"},
             difference <= margin && difference >= -margin,
             $sformatf("FP_INDEX %0d, STS_FP_INDEX %0d", r.fp_index[15:0],
                       r.sts_fp_index[15:0]));

  // last STS pulse at the ADC port to the TS_READY interrupt
  last_arrival = arrival(src, tx_rmarker + 128 * longint'(sts_samples() - NVU_STS_GAP
                                                          - (prf ? 4 : 8)), 0);
  last_cycle = longint'($floor(last_arrival / 1024.0));
  check_true({label, ": TS_READY seen"}, r.ts_ready_cycle >= 0,
             $sformatf("events 0x%0h", r.events));
  if (r.ts_ready_cycle < 0) return;
  latency = r.ts_ready_cycle - last_cycle;
  check_true({label, ": TS_READY within 2,496 cycles of the last STS pulse"},
             latency > 0 && latency <= TS_READY_BUDGET, $sformatf("%0d cycles", latency));
  if (latency > worst_latency) worst_latency = int'(latency);
  trace($sformatf("#data latency %s %0d", label, latency));
  $display("%s: TS_READY %0d cycles after the last STS pulse at the ADC port (%s)", label,
           latency, data_mode());
endfunction

// ============================================================================
// One frame from the anchor to the tag
// ============================================================================
task automatic data_frame(string label, output data_result_t r, output longint rmarker);
  start_rx(TAG);
  send_frame(ANCHOR, data_lead(), rmarker);
  finish_data_frame(label, rmarker, r);
endtask

// Transmit check, reception and RX_TS of a frame already sent
task automatic finish_data_frame(string label, longint rmarker, output data_result_t r);
  trace($sformatf("#send %s %0d", label, rmarker));
  fork
    check_data_tx(ANCHOR, rmarker, label);
    collect_data(TAG, data_limit(), r);
  join
  trace_rx(TAG, r, label);
  check_rx_ts(r, rmarker, label);
endtask

// RX_TS of a received frame within one sample of the true first path at antenna
// 0. A frame that ends under results hold latches no result, so it is left out.
function automatic void check_rx_ts(data_result_t r, longint tx_rmarker, string label);
  real expected_ts;
  real error;
  if (!r.done || r.events[NVU_EVT_DROPPED]) return;
  expected_ts = arrival(ANCHOR, tx_rmarker, 0) - real'(ant_rx[TAG]);
  error = -time_diff(expected_ts, longint'(r.rx_ts));
  check_true({label, ": RX_TS within one sample of the true first path at antenna 0"},
             error >= -128.0 && error <= 128.0, $sformatf("error %.1f units", error));
endfunction

task automatic data_setup(string label, int rearm = 0, int pto = 0, int sfdto = 0, int fto = 0);
  mode_name = data_mode();
  pick_tables();
  pick_shift();
  draw_antenna_delays();
  draw_channel(1, 0.0);
  draw_keys();
  configure_data(ANCHOR);
  configure_data(TAG, rearm, pto, sfdto, fto);
  if (payload_len > 0) load_payload(ANCHOR);
  trace_channel(label);
endtask

// Offset in the channel after the channel draw, NCO_INIT stays zero
function automatic void set_offset(real ppm);
  offset_ppm = ppm;
  apply_channel(ANCHOR);
  apply_channel(TAG);
endfunction

// ============================================================================
// STS tests
// ============================================================================
task automatic test_sts_frame();
  data_result_t r;
  longint       rmarker;
  int           frames;

  if (!$value$plusargs("frames=%d", frames)) frames = 1;
  pulse_dump[ANCHOR] = 1'b1;
  data_setup("sts");
  set_offset(0.0);
  for (int k = 0; k < frames; k++) begin
    string label;
    label = $sformatf("sts%0d", k);
    data_frame(label, r, rmarker);
    check_data_rx(r, label);
    check_sts_rx(ANCHOR, rmarker, r, label);
    clear_events(TAG);
  end
  pulse_dump[ANCHOR] = 1'b0;
  if (worst_latency >= 0) $display("sts: worst TS_READY latency %0d cycles", worst_latency);
endtask

// Honest frames at +40 and -40 ppm with NCO_INIT = 0, slips inside the STS
task automatic test_sts_drift();
  data_result_t r;
  longint       rmarker;
  int           frames;
  real          sign;

  if (!$value$plusargs("frames=%d", frames)) frames = 3;
  data_setup("drift");
  for (int k = 0; k < 2 * frames; k++) begin
    string label;
    sign = (k < frames) ? 1.0 : -1.0;
    set_offset(40.0 * sign);
    label = $sformatf("drift%s40_%0d", (sign > 0.0) ? "+" : "-", k % frames);
    data_frame(label, r, rmarker);
    check_data_rx(r, label);
    check_sts_rx(ANCHOR, rmarker, r, label);
    check_true({label, ": slips counted at 40 ppm"}, r.slips[15:0] != 0,
               $sformatf("SLIPS %0d", $signed(r.slips[15:0])));
    clear_events(TAG);
  end
endtask

// Anchor and tag disagree on the key, so the STS carries random polarities
task automatic test_sts_forged();
  data_result_t r;
  longint       rmarker;
  int           frames;

  if (!$value$plusargs("frames=%d", frames)) frames = 4;
  data_setup("forged");
  set_offset(0.0);
  for (int k = 0; k < frames; k++) begin
    string label;
    label = $sformatf("forged%0d", k);
    sts_key[ANCHOR] = {$urandom(), $urandom(), $urandom(), $urandom()};
    write_keys(ANCHOR);
    data_frame(label, r, rmarker);
    check_true({label, ": ATTACK event and flag"}, r.events[NVU_EVT_ATTACK]
               && r.frame[NVU_RES_ATTACK], $sformatf("events 0x%0h, RES_FRAME 0x%08h",
                                                     r.events, r.frame));
    check_true({label, ": STS first path not trusted"}, !r.frame[NVU_RES_STS_VALID],
               $sformatf("RES_FRAME 0x%08h", r.frame));
    check_true({label, ": preamble timestamps still reported"}, r.frame[NVU_RES_TS_VALID]
               && r.frame[NVU_RES_FP_VALID], $sformatf("RES_FRAME 0x%08h", r.frame));
    clear_events(TAG);
  end
endtask

// An attacker's preamble and SFD in the tag's code, shifted against the
// anchor's valid STS. The anchor sends no preamble, so its code is cleared.
task automatic test_sts_early();
  data_result_t r;
  longint       rmarker;
  int           shifts [3] = '{0, -6, 6};
  logic [255:0] tag_code;

  data_setup("early");
  set_offset(0.0);
  tag_code = code_words;
  for (int w = 0; w < NVU_CODE_WORDS; w++) wr(ANCHOR, NVU_REG_CODE0 + 16'(4 * w), 32'h0);

  foreach (shifts[k]) begin
    string  label;
    longint first;
    label = $sformatf("early_shift%0d", shifts[k]);
    start_rx(TAG);
    send_frame(ANCHOR, data_lead(), rmarker);
    first = rmarker / 128 - shr_samples() - 8 * tx_offset[ANCHOR] + shifts[k];
    air[0].chan.set_preamble(tag_code, lc(), spread(), psr, rx_sfd_table, sfd_symbols(), first);
    trace($sformatf("#send %s %0d synth %0d", label, rmarker, first));
    fork
      begin
        bit seen;
        wait_events(ANCHOR, 1 << NVU_EVT_TX_DONE, data_limit(), seen);
        check_true({label, ": TX_DONE"}, seen);
        events[ANCHOR] = '0;
      end
      collect_data(TAG, data_limit(), r);
    join
    air[0].chan.stop_preamble();
    trace_rx(TAG, r, label);
    if (shifts[k] == 0) begin
      check_true({label, ": aligned STS trusted"}, r.frame[NVU_RES_STS_VALID]
                 && !r.frame[NVU_RES_ATTACK], $sformatf("RES_FRAME 0x%08h", r.frame));
    end else begin
      check_true({label, ": shifted STS raises ATTACK"}, r.events[NVU_EVT_ATTACK]
                 && r.frame[NVU_RES_ATTACK] && !r.frame[NVU_RES_STS_VALID],
                 $sformatf("events 0x%0h, RES_FRAME 0x%08h", r.events, r.frame));
      check_true({label, ": RX timestamps still reported"}, r.frame[NVU_RES_TS_VALID],
                 $sformatf("RES_FRAME 0x%08h", r.frame));
    end
    clear_events(TAG);
  end
endtask

// Missed and failed frames cost only themselves: the counter comes from
// STS_FRAME at every start and re-arm and is never advanced by the hardware.
task automatic test_sts_frame_counter();
  data_result_t r;
  longint       rmarker;
  bit           seen;
  int           pto;
  logic [31:0]  base;

  pto = 20 * frame_lead();
  data_setup("counter", 1, pto);
  set_offset(0.0);
  base = sts_frame[ANCHOR];

  // frame F received
  data_frame("counter_f0", r, rmarker);
  check_sts_rx(ANCHOR, rmarker, r, "counter_f0");
  clear_events(TAG);

  // frame F+1 is lost in the channel; the tag firmware moves on to F+2
  set_frame_counter(ANCHOR, base + 1);
  set_frame_counter(TAG, base + 1);
  start_rx(TAG);
  path_gain[0] = 0.0;
  apply_channel(ANCHOR);
  send_frame(ANCHOR, data_lead(), rmarker);
  check_data_tx(ANCHOR, rmarker, "counter_lost");
  wait_events(TAG, 1 << NVU_EVT_PTO, pto + data_limit(), seen);
  check_true("counter_lost: PTO for the lost frame", seen);
  path_gain[0] = amplitude;
  apply_channel(ANCHOR);
  set_frame_counter(TAG, base + 2);
  clear_events(TAG);
  wait_events(TAG, 1 << NVU_EVT_REARM, pto + 400, seen);
  check_true("counter_lost: re-arm after the commit", seen);
  clear_events(TAG);

  // frame F+2 on the re-armed receiver
  set_frame_counter(ANCHOR, base + 2);
  send_frame(ANCHOR, data_lead(), rmarker);
  fork
    check_data_tx(ANCHOR, rmarker, "counter_f2");
    collect_data(TAG, data_limit(), r);
  join
  trace_rx(TAG, r, "counter_f2");
  check_sts_rx(ANCHOR, rmarker, r, "counter_f2");
  clear_events(TAG);

  // frame F+3 fails its SFD, the tag moves on to F+4
  set_frame_counter(ANCHOR, base + 3);
  set_frame_counter(TAG, base + 3);
  start_rx(TAG);
  set_tx_table(flip_last(rx_sfd_table));
  send_frame(ANCHOR, data_lead(), rmarker);
  wait_events(TAG, 1 << NVU_EVT_SFD_FAIL, data_limit(), seen);
  check_true("counter_fail: SFD_FAIL", seen, $sformatf("events 0x%0h", events_of(TAG)));
  set_frame_counter(TAG, base + 4);

  // A table write while busy is refused, so the anchor's table is restored after its TX_DONE
  wait_events(ANCHOR, 1 << NVU_EVT_TX_DONE, data_limit(), seen);
  set_tx_table(rx_sfd_table);
  clear_events(ANCHOR);
  clear_events(TAG);
  wait_events(TAG, 1 << NVU_EVT_REARM, pto + 400, seen);
  check_true("counter_fail: re-arm after the commit", seen);
  clear_events(TAG);

  set_frame_counter(ANCHOR, base + 4);
  send_frame(ANCHOR, data_lead(), rmarker);
  fork
    check_data_tx(ANCHOR, rmarker, "counter_f4");
    collect_data(TAG, data_limit(), r);
  join
  trace_rx(TAG, r, "counter_f4");
  check_sts_rx(ANCHOR, rmarker, r, "counter_f4");
endtask

// Waits until the tag's receiver is inside the first STS segment
task automatic wait_in_sts(output bit seen);
  wait_events(TAG, 1 << NVU_EVT_SFD, data_limit(), seen);
  repeat (64 + $urandom_range(3000)) @(posedge clk);
endtask

// Abort, frame timeout and reset in the middle of an STS segment
task automatic test_sts_interrupt();
  data_result_t r;
  longint       rmarker;
  bit           seen;
  logic [31:0]  status;
  string        kind;
  longint       written;

  if (!$value$plusargs("kind=%s", kind)) kind = "abort";

  // FTO counts from the hunting start and expires a third into the STS
  if (kind == "fto")
    data_setup("interrupt", 1, 0, 0, int'((longint'(data_lead()) * 8 + shr_samples()
                                           + NVU_STS_GAP + NVU_STS_ACTIVE / 3) / 8));
  else data_setup("interrupt");
  set_offset(0.0);

  start_rx(TAG);
  send_frame(ANCHOR, data_lead(), rmarker);
  case (kind)
    "abort": begin
      wait_in_sts(seen);
      check_true("abort: SFD before the abort", seen);
      wr(TAG, NVU_REG_CTRL, 32'(1 << NVU_CTRL_ABORT));
      written = sys_cycle[TAG];
      rd(TAG, NVU_REG_STATUS, status);
      while (status[NVU_STATUS_BUSY] && sys_cycle[TAG] < written + 40) rd(TAG, NVU_REG_STATUS, status);
      check_true("abort: idle within the abort bound", !status[NVU_STATUS_BUSY]
                 && sys_cycle[TAG] <= written + NVU_ABORT_BOUND + 6,
                 $sformatf("STATUS 0x%08h %0d cycles after the write", status,
                           sys_cycle[TAG] - written));
      wait_events(TAG, 1 << NVU_EVT_ABORTED, 40, seen);
      check_true("abort: ABORTED event", seen);
      check_true("abort: afe_rx_en low", afe_rx_en[TAG] === 1'b0);
    end
    "fto": begin
      wait_events(TAG, 1 << NVU_EVT_FTO, data_limit(), seen);
      check_true("fto: FTO inside the STS", seen && events_of(TAG)[NVU_EVT_SFD],
                 $sformatf("events 0x%0h", events_of(TAG)));
      rd(TAG, NVU_REG_RES_FRAME, status);
      check_true("fto: failed set", status[NVU_RES_FAILED], $sformatf("0x%08h", status));
      wait_events(TAG, 1 << NVU_EVT_REARM, 200, seen);
      check_true("fto: re-arm after FTO", seen);
      wr(TAG, NVU_REG_CTRL, 32'(1 << NVU_CTRL_ABORT));
      repeat (20) @(posedge clk);
      configure_data(TAG);
    end
    "reset": begin
      wait_in_sts(seen);
      check_true("reset: SFD before the reset", seen);
      @(negedge clk);
      rst_n[TAG] = 1'b0;
      repeat ($urandom_range(8, 2)) @(posedge clk);
      @(negedge clk);
      rst_n[TAG] = 1'b1;
      repeat (4) @(posedge clk);
      rd(TAG, NVU_REG_STATUS, status);
      check_eq("reset: STATUS after reset", 0, longint'(status));
      check_true("reset: afe_rx_en low", afe_rx_en[TAG] === 1'b0);
      configure_data(TAG);
    end
    default: fail("interrupt kind", "abort, fto or reset", kind);
  endcase
  wait_events(ANCHOR, 1 << NVU_EVT_TX_DONE, data_limit(), seen);
  clear_events(ANCHOR);
  clear_events(TAG);
  repeat (200) @(posedge clk);

  // the next frame is received with its STS
  data_frame({kind, "_after"}, r, rmarker);
  check_data_rx(r, {kind, "_after"});
  check_sts_rx(ANCHOR, rmarker, r, {kind, "_after"});
endtask

// Key and IV writes while the tag receives are refused and flagged
task automatic test_sts_busy_key();
  data_result_t r;
  longint       rmarker;
  bit           seen;
  logic [31:0]  err;

  data_setup("busy_key");
  set_offset(0.0);
  wr(TAG, NVU_REG_ERR, 32'hFFFF_FFFF);
  start_rx(TAG);
  send_frame(ANCHOR, data_lead(), rmarker);
  fork
    check_data_tx(ANCHOR, rmarker, "busy_key");
    begin
      wait_events(TAG, 1 << NVU_EVT_DETECT, data_limit(), seen);
      check_true("busy_key: DETECT", seen);
      wr(TAG, NVU_REG_STS_KEY0 + 16'(4 * $urandom_range(3)), $urandom());
      wr(TAG, NVU_REG_STS_IV0 + 16'(4 * $urandom_range(3)), $urandom());
      rd(TAG, NVU_REG_ERR, err);
      check_true("busy_key: ERR.BUSY_KEY", err[NVU_ERR_BUSY_KEY], $sformatf("0x%08h", err));
      collect_data(TAG, data_limit(), r);
    end
  join
  trace_rx(TAG, r, "busy_key");
  check_true("busy_key: BUSY_WR event", r.events[NVU_EVT_BUSY_WR],
             $sformatf("events 0x%0h", r.events));
  check_sts_rx(ANCHOR, rmarker, r, "busy_key");
  clear_events(TAG);

  // the refused writes left the key in place for the next frame
  data_frame("busy_key_next", r, rmarker);
  check_sts_rx(ANCHOR, rmarker, r, "busy_key_next");
endtask

// ============================================================================
// Data tests
// ============================================================================
task automatic test_data_frame();
  data_result_t r;
  longint       rmarker;
  int           ppm;
  int           frames;

  if (!$value$plusargs("frames=%d", frames)) frames = 1;
  if (!$value$plusargs("ppm=%d", ppm)) ppm = 0;
  if (!$value$plusargs("sigma=%f", noise_sigma)) noise_sigma = 2.0;
  pulse_dump[ANCHOR] = 1'b1;
  data_setup("data");
  set_offset(real'(ppm));
  trace($sformatf("#data snr amplitude %.3f sigma %.3f ppm %0d", amplitude, noise_sigma, ppm));
  for (int k = 0; k < frames; k++) begin
    string label;
    label = $sformatf("data%0d", k);
    if (k > 0) begin
      draw_payload(payload_len);
      load_payload(ANCHOR);
    end
    data_frame(label, r, rmarker);
    check_data_rx(r, label);
    check_sts_rx(ANCHOR, rmarker, r, label);
    clear_events(TAG);
  end
  pulse_dump[ANCHOR] = 1'b0;
endtask

// Back-to-back frames with payloads, the receiver re-armed at once
task automatic test_data_back_to_back();
  localparam int FRAMES = 3;
  data_result_t r;
  longint       rmarker;
  int           lengths [FRAMES] = '{37, 127, 5};
  byte unsigned sent [FRAMES][$];

  draw_payload(lengths[0]);
  data_setup("b2b_data");
  set_offset(0.0);
  start_rx(TAG);
  for (int k = 0; k < FRAMES; k++) begin
    string label;
    label = $sformatf("b2b_data%0d", k);
    draw_payload(lengths[k]);
    mode_name = data_mode();
    configure_data(ANCHOR);
    load_payload(ANCHOR);
    send_frame(ANCHOR, (k == 0) ? data_lead() : 200, rmarker);
    fork
      check_data_tx(ANCHOR, rmarker, label);
      collect_data(TAG, data_limit(), r);
    join
    if (k < FRAMES - 1) start_rx(TAG);
    trace_rx(TAG, r, label);
    check_data_rx(r, label);
    clear_events(TAG);
    clear_events(ANCHOR);
  end
endtask

// Noise bursts over chosen PHR or payload symbols. The post-check decodes the
// dumped ADC samples with the float receiver and compares the outcomes.
task automatic noise_burst(int first_symbol, int symbols, real sigma, longint rmarker,
                           int from_phr);
  longint start_units;
  longint stop_units;
  longint start_sample;
  longint stop_sample;
  int     length;
  length = from_phr ? 64 : data_symbol_samples();
  start_units = rmarker + 128 * (longint'(sts_samples()) + (from_phr ? 0 : PHR_SAMPLES)
                                 + longint'(first_symbol) * length);
  stop_units = start_units + 128 * longint'(symbols) * length;
  start_sample = longint'($floor(arrival(ANCHOR, start_units, 0) / 128.0)) - 8 * rx_offset[TAG];
  stop_sample = longint'($floor(arrival(ANCHOR, stop_units, 0) / 128.0)) - 8 * rx_offset[TAG];
  trace($sformatf("#data burst first %0d symbols %0d sigma %.3f phr %0d", first_symbol, symbols,
                  sigma, from_phr));
  air[0].chan.set_noise_step(start_sample, sigma);
  while (8 * (air[0].chan.cycle + 1) < stop_sample) @(posedge clk);
  air[0].chan.set_noise_step(-1, 0.0);
endtask

function automatic void trace_adc_reference(longint rmarker, string label);
  trace($sformatf("#data adc %s phr_arrival %.6f gain %.9g phase %.9g antenna0 %.9g antenna1 %.9g chain %0d",
                  label, arrival(ANCHOR, rmarker + 128 * longint'(sts_samples()), 0) / 128.0,
                  path_gain[0], path_phase[0], air[0].chan.antenna_phase[0],
                  air[0].chan.antenna_phase[1], chain));
endfunction

task automatic test_data_errors();
  data_result_t r;
  longint       rmarker;
  string        kind;
  int           first;
  int           symbols;
  real          sigma;
  bit           seen;
  byte unsigned kept [$];

  if (!$value$plusargs("kind=%s", kind)) kind = "fix";
  draw_payload(127);
  data_setup("errors", (kind == "phr") ? 1 : 0);
  set_offset(0.0);

  // a good frame first fills the RX buffer
  data_frame("errors_first", r, rmarker);
  check_data_rx(r, "errors_first");
  kept = r.octets;
  clear_events(TAG);
  draw_payload(127);
  load_payload(ANCHOR);

  case (kind)
    "fix":  begin first = 200; symbols = 16; sigma = 300.0; end
    "fail": begin first = 300; symbols = 90; sigma = 300.0; end
    default: begin first = 4;  symbols = 24; sigma = 300.0; end
  endcase
  start_rx(TAG);
  send_frame(ANCHOR, data_lead(), rmarker);
  trace_adc_reference(rmarker, kind);
  dump_adc[TAG] = 1'b1;
  fork
    check_data_tx(ANCHOR, rmarker, kind);
    collect_data(TAG, data_limit(), r);
    noise_burst(first, symbols, sigma, rmarker, kind == "phr");
  join
  dump_adc[TAG] = 1'b0;
  trace_rx(TAG, r, kind);

  case (kind)
    "fix": check_true("fix: a short burst is corrected", r.done && !r.events[NVU_EVT_PAY_ERR],
                      $sformatf("events 0x%0h", r.events));
    "fail": begin
      check_true("fail: PAY_ERR for a long burst", r.events[NVU_EVT_PAY_ERR],
                 $sformatf("events 0x%0h", r.events));
      check_true("fail: RX_INFO keeps the PHR", r.rx_info[17], $sformatf("0x%08h", r.rx_info));
    end
    default: begin
      check_true("phr: PHR_ERR and a failed set", r.events[NVU_EVT_PHR_ERR]
                 && r.frame[NVU_RES_FAILED] && !r.rx_info[17],
                 $sformatf("events 0x%0h, RES_FRAME 0x%08h, RX_INFO 0x%08h", r.events, r.frame,
                           r.rx_info));
      read_rx_buffer(TAG, 127, r.octets);
      check_true("phr: nothing written to the RX buffer", r.octets == kept);
      wait_events(TAG, 1 << NVU_EVT_REARM, 400, seen);
      check_true("phr: auto re-arm after the PHR error", seen
                 || r.events[NVU_EVT_REARM]);
      clear_events(TAG);

      // the re-armed receiver takes the next frame
      draw_payload(60);
      configure_data(ANCHOR);
      load_payload(ANCHOR);
      send_frame(ANCHOR, data_lead(), rmarker);
      fork
        check_data_tx(ANCHOR, rmarker, "phr_next");
        collect_data(TAG, data_limit(), r);
      join
      trace_rx(TAG, r, "phr_next");
      check_data_rx(r, "phr_next");
    end
  endcase
endtask

// Two-way ranging with payloads in both directions
task automatic test_data_twr();
  data_result_t reply;
  longint       poll_rmarker;
  longint       reply_units;
  bit           responded;
  bit           responder_done = 1'b0;
  byte unsigned poll_payload [$];
  byte unsigned reply_payload [$];
  longint       round_trip;
  real          expected;

  draw_payload(90);
  poll_payload = payload;
  data_setup("twr_data");
  set_offset(0.0);
  draw_payload(48);
  reply_payload = payload;
  configure_data(TAG);
  load_payload(TAG);
  payload = poll_payload;
  payload_len = poll_payload.size();
  reply_units = 128 * (shr_samples() + tail_samples()) + 1024 * 3000;
  pulse_dump[ANCHOR] = 1'b1;
  pulse_dump[TAG] = 1'b1;

  start_rx(TAG);
  send_frame(ANCHOR, data_lead(), poll_rmarker);
  fork
    begin
      check_data_tx(ANCHOR, poll_rmarker, "poll");
      start_rx(ANCHOR);
      payload = reply_payload;
      payload_len = reply_payload.size();
      collect_data(ANCHOR, int'(reply_units / 1024) + data_limit(), reply);
    end
    begin
      device[1].fw.respond(reply_units, data_limit() + int'(reply_units / 1024), responded);
      responder_done = 1'b1;
    end
    begin
      // drift reference of the reply, known once the responder has planned it
      wait (device[1].fw.replies_planned > 0 || responder_done);
      if (device[1].fw.replies_planned > 0)
        set_frame_reference(TAG, longint'(device[1].fw.reply_dx_time));
    end
  join
  payload = reply_payload;
  payload_len = reply_payload.size();
  if (responded) trace_tx(TAG, longint'(device[1].fw.reply_dx_time), "reply");
  pulse_dump[ANCHOR] = 1'b0;
  pulse_dump[TAG] = 1'b0;
  check_true("responder completed the exchange", responded);
  trace_rx(ANCHOR, reply, "reply");
  if (!responded) return;

  // the tag's copy of the poll payload
  begin
    byte unsigned poll_rx [$];
    read_rx_buffer(TAG, poll_payload.size(), poll_rx);
    payload = poll_payload;
    payload_len = poll_payload.size();
    check_octets(poll_rx, "poll at the tag");
  end
  payload = reply_payload;
  payload_len = reply_payload.size();
  check_data_rx(reply, "reply at the anchor");

  // Both RX timestamps have their RX antenna delay taken off and both TX timestamps have the
  // TX delay added, so all four delays come off the two arrivals.
  round_trip = signed_diff(longint'(reply.rx_ts), wrap(poll_rmarker + ant_tx[ANCHOR]))
               - signed_diff(longint'(device[1].fw.reply_tx_ts), longint'(device[1].fw.reply_rx_ts));
  expected = arrival(ANCHOR, poll_rmarker, 0) - real'(poll_rmarker)
             + arrival(TAG, longint'(device[1].fw.reply_dx_time), 0)
             - real'(device[1].fw.reply_dx_time)
             - real'(ant_rx[ANCHOR] + ant_rx[TAG] + ant_tx[ANCHOR] + ant_tx[TAG]);
  check_count++;
  if (real'(round_trip) - expected > 256.0 || real'(round_trip) - expected < -256.0)
    fail("round trip with payloads", $sformatf("%.1f within 256 units", expected),
         $sformatf("%0d", round_trip));
endtask

// Frames without STS carry their first PHR symbol in every preamble mode, and
// a frame whose last SFD symbol is wrong writes nothing.
task automatic test_data_no_sts();
  data_result_t r;
  longint       rmarker;
  byte unsigned kept [$];
  bit           seen;

  sts_segs = 0;
  for (int m = 0; m < 8; m++) begin
    string label;
    prf = m & 1;
    code_len = (m >> 1) & 1;
    sfd_len = (m >> 2) & 1;
    psr = 64;
    label = $sformatf("nosts_p%0d_c%0d_s%0d", prf, lc(), sfd_symbols());
    draw_payload(20 + m);
    data_setup(label);
    set_offset(0.0);
    data_frame(label, r, rmarker);
    check_data_rx(r, label);

    // a receiver left busy by a lost frame would refuse the next mode
    if (!r.done) begin
      wr(TAG, NVU_REG_CTRL, 32'(1 << NVU_CTRL_ABORT));
      repeat (20) @(posedge clk);
    end
    clear_events(TAG);
  end
  kept = r.octets;

  // wrong last SFD symbol: cancelled, no PHR decoded, buffer untouched
  draw_payload(payload_len);
  configure_data(TAG, 1);
  load_payload(ANCHOR);
  set_tx_table(flip_last(rx_sfd_table));
  start_rx(TAG);
  send_frame(ANCHOR, data_lead(), rmarker);
  wait_events(TAG, 1 << NVU_EVT_SFD_FAIL, data_limit(), seen);
  check_true("cancelled: SFD_FAIL", seen, $sformatf("events 0x%0h", events_of(TAG)));
  wait_events(ANCHOR, 1 << NVU_EVT_TX_DONE, data_limit(), seen);
  repeat (200) @(posedge clk);
  poll_events(TAG);
  check_true("cancelled: no PHR decoded", !events_of(TAG)[NVU_EVT_PHR_ERR]
             && !events_of(TAG)[NVU_EVT_RX_DONE], $sformatf("events 0x%0h", events_of(TAG)));
  read_rx_buffer(TAG, kept.size(), r.octets);
  check_true("cancelled: RX buffer untouched", r.octets == kept);
endtask

// Host reads of the RX buffer while the receiver writes it
task automatic test_data_rx_buffer();
  data_result_t r;
  longint       rmarker;
  localparam int LENGTH = 300;
  byte unsigned old_octets [$];
  int           reads;
  int           switched;
  bit           finished;

  draw_payload(LENGTH);
  data_setup("rxbuf");
  set_offset(0.0);
  data_frame("rxbuf_first", r, rmarker);
  check_data_rx(r, "rxbuf_first");
  old_octets = r.octets;
  clear_events(TAG);
  draw_payload(LENGTH);
  load_payload(ANCHOR);

  start_rx(TAG);
  send_frame(ANCHOR, data_lead(), rmarker);
  fork
    check_data_tx(ANCHOR, rmarker, "rxbuf_race");
    begin
      bit seen;
      wait_events(TAG, 1 << NVU_EVT_SFD, data_limit(), seen);
      check_true("rxbuf: SFD", seen);
      set_idle(TAG, 0, 1);
      reads = 0;
      switched = 0;
      finished = 1'b0;
      while (!finished) begin
        for (int w = 0; w < (LENGTH + 3) / 4 && !finished; w++) begin
          logic [31:0] word;
          logic [31:0] old_word;
          logic [31:0] new_word;
          rd(TAG, NVU_WIN_RX_BUF + 16'(4 * w), word);
          old_word = '0;
          new_word = '0;
          for (int b = 0; b < 4; b++)
            if (4 * w + b < LENGTH) begin
              old_word[8*b+:8] = old_octets[4*w+b];
              new_word[8*b+:8] = payload[4*w+b];
            end
          reads++;
          check_count++;
          if (word != old_word && word != new_word)
            fail("rxbuf: a read meeting a receiver write", $sformatf("0x%08h or 0x%08h",
                 old_word, new_word), $sformatf("0x%08h at word %0d", word, w));
          if (word == new_word && word != old_word) switched++;
          if (irq[TAG] === 1'b1) poll_events(TAG);
          finished = (events_of(TAG) & EVT_DATA_END) != 0;
        end
      end
      set_idle(TAG, 3, 8);
      collect_data(TAG, 400, r);
    end
  join
  trace_rx(TAG, r, "rxbuf_race");
  check_data_rx(r, "rxbuf_race");
  check_true("rxbuf: reads during the payload saw new words", switched > 0 && reads > (LENGTH + 3) / 4,
             $sformatf("%0d reads, %0d new", reads, switched));
endtask

// Every event of the interrupt table raised at the top level
task automatic test_data_irq();
  data_result_t r;
  longint       rmarker;
  logic [31:0]  seen_events;
  bit           seen;
  int           pto;

  seen_events = '0;
  draw_payload(40);
  pto = 4 * frame_lead();
  data_setup("irq");
  set_offset(0.0);

  // good frame: TX_DONE, RX_DONE, DETECT, SFD, TS_READY, CIR_PUB
  start_rx(TAG);
  send_frame(ANCHOR, data_lead(), rmarker);
  fork
    begin
      wait_events(ANCHOR, 1 << NVU_EVT_TX_DONE, data_limit(), seen);
      seen_events |= events_of(ANCHOR);
    end
    collect_data(TAG, data_limit(), r);
  join
  seen_events |= r.events;
  check_data_rx(r, "irq_good");
  clear_events(TAG);
  clear_events(ANCHOR);

  // forged STS: ATTACK; key write while busy: BUSY_WR
  sts_key[ANCHOR] = ~sts_key[TAG];
  write_keys(ANCHOR);
  start_rx(TAG);
  send_frame(ANCHOR, data_lead(), rmarker);
  wait_events(TAG, 1 << NVU_EVT_DETECT, data_limit(), seen);
  wr(TAG, NVU_REG_STS_KEY0, 32'h1234_5678);
  collect_data(TAG, data_limit(), r);
  seen_events |= r.events;

  // The tag can end its reception early, and the anchor ignores key writes and starts while it
  // still sends, so every step waits for TX_DONE.
  wait_events(ANCHOR, 1 << NVU_EVT_TX_DONE, data_limit(), seen);
  check_true("irq: forged frame sent", seen, $sformatf("events 0x%0h", events_of(ANCHOR)));
  sts_key[ANCHOR] = sts_key[TAG];
  write_keys(ANCHOR);
  clear_events(ANCHOR);
  clear_events(TAG);

  // payload burst: PAY_ERR; PHR burst with re-arm: PHR_ERR, REARM
  configure_data(TAG, 1, pto);
  for (int k = 0; k < 2; k++) begin
    start_rx(TAG);
    send_frame(ANCHOR, data_lead(), rmarker);
    fork
      collect_data(TAG, data_limit(), r);
      noise_burst(k ? 4 : 50, k ? 24 : 90, 300.0, rmarker, k);
    join
    seen_events |= r.events;
    check_true(k ? "irq: PHR_ERR after a PHR burst" : "irq: PAY_ERR after a payload burst",
               r.events[k ? NVU_EVT_PHR_ERR : NVU_EVT_PAY_ERR],
               $sformatf("events 0x%0h", r.events));
    wait_events(ANCHOR, 1 << NVU_EVT_TX_DONE, data_limit(), seen);
    check_true("irq: burst frame sent", seen, $sformatf("events 0x%0h", events_of(ANCHOR)));
    wait_events(TAG, 1 << NVU_EVT_REARM, 400, seen);
    seen_events |= events_of(TAG);
    wr(TAG, NVU_REG_CTRL, 32'(1 << NVU_CTRL_ABORT));
    repeat (20) @(posedge clk);
    poll_events(TAG);
    seen_events |= events_of(TAG);
    clear_events(TAG);
    clear_events(ANCHOR);
  end

  // PTO and REARM without a frame, then ABORTED
  start_rx(TAG);
  wait_events(TAG, 1 << NVU_EVT_PTO, pto + 200, seen);
  wait_events(TAG, 1 << NVU_EVT_REARM, 200, seen);
  wr(TAG, NVU_REG_CTRL, 32'(1 << NVU_CTRL_ABORT));
  repeat (20) @(posedge clk);
  poll_events(TAG);
  seen_events |= events_of(TAG);
  clear_events(TAG);

  // SFDTO (SFD of all +1) and SFD_FAIL (wrong last symbol)
  configure_data(TAG, 0, 0, int'(shr_samples() / 8) + 40 * symbol() / 8);
  for (int k = 0; k < 2; k++) begin
    logic [31:0] table_words;
    table_words = '0;
    for (int j = 0; j < sfd_symbols(); j++) table_words[2*j+:2] = NVU_TERN_POS;
    set_tx_table(k ? flip_last(rx_sfd_table) : table_words);
    start_rx(TAG);
    send_frame(ANCHOR, data_lead(), rmarker);
    wait_events(TAG, (1 << NVU_EVT_SFDTO) | (1 << NVU_EVT_SFD_FAIL), data_limit(), seen);
    check_true(k ? "irq: SFD_FAIL for a wrong last SFD symbol" : "irq: SFDTO for an SFD of all +1",
               events_of(TAG)[k ? NVU_EVT_SFD_FAIL : NVU_EVT_SFDTO],
               $sformatf("events 0x%0h", events_of(TAG)));
    seen_events |= events_of(TAG);
    wait_events(ANCHOR, 1 << NVU_EVT_TX_DONE, data_limit(), seen);
    repeat (100) @(posedge clk);
    clear_events(ANCHOR);
    clear_events(TAG);
  end
  set_tx_table(rx_sfd_table);

  // FTO during the preamble
  configure_data(TAG, 0, 0, 0, frame_lead() + 200);
  start_rx(TAG);
  send_frame(ANCHOR, data_lead(), rmarker);
  wait_events(TAG, 1 << NVU_EVT_FTO, data_limit(), seen);
  seen_events |= events_of(TAG);
  wait_events(ANCHOR, 1 << NVU_EVT_TX_DONE, data_limit(), seen);
  clear_events(ANCHOR);
  clear_events(TAG);

  // LATE: delayed TX in the past
  wr(ANCHOR, NVU_REG_DX_TIME_LO, 32'h0);
  wr(ANCHOR, NVU_REG_DX_TIME_HI, 32'h0);
  wr(ANCHOR, NVU_REG_CTRL, 32'((1 << NVU_CTRL_TX_START) | (1 << NVU_CTRL_DELAYED)));
  wait_events(ANCHOR, 1 << NVU_EVT_LATE, 100, seen);
  seen_events |= events_of(ANCHOR);
  clear_events(ANCHOR);

  // DROPPED under results hold
  configure_data(TAG);
  wr(TAG, NVU_REG_HOLD, 32'h1);
  data_frame("irq_held", r, rmarker);
  seen_events |= r.events;
  wr(TAG, NVU_REG_HOLD, 32'h0);

  for (int e = 0; e < NVU_EVT_W; e++)
    check_true($sformatf("event %0d raised at the top level", e), seen_events[e],
               $sformatf("events seen 0x%05h", seen_events));
  trace($sformatf("#data events %05h", seen_events));

  // the pin follows IRQ_PEND and IRQ_EN
  wr(TAG, NVU_REG_IRQ_EN, 32'h0);
  wr(TAG, NVU_REG_CTRL, 32'(1 << NVU_CTRL_ABORT));
  repeat (4) @(posedge clk);
  check_true("irq low with every event masked", irq[TAG] === 1'b0);
  wr(TAG, NVU_REG_IRQ_EN, 32'h3FFFF);
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic run_data_test(string name);
  int value;
  if ($value$plusargs("sts=%d", value)) sts_segs = value;
  if ($value$plusargs("rate=%d", value)) rate_high = value;
  if ($value$plusargs("len=%d", value)) draw_payload(value);
  mode_name = data_mode();
  trace($sformatf("#data mode sts %0d rate %0d len %0d", sts_segs, rate_high, payload_len));
  case (name)
    "sts_frame":     test_sts_frame();
    "sts_drift":     test_sts_drift();
    "sts_forged":    test_sts_forged();
    "sts_early":     test_sts_early();
    "sts_counter":   test_sts_frame_counter();
    "sts_interrupt": test_sts_interrupt();
    "sts_busy_key":  test_sts_busy_key();
    "data_frame":    test_data_frame();
    "data_b2b":      test_data_back_to_back();
    "data_errors":   test_data_errors();
    "data_twr":      test_data_twr();
    "data_no_sts":   test_data_no_sts();
    "data_rx_buffer": test_data_rx_buffer();
    "data_irq":      test_data_irq();
    "data_stages":   test_data_stages();
    "sts_truth":     test_sts_truth();
    "sts_angle":     test_sts_angle();
    "sts_fto_edge":  test_sts_fto_edge();
    default:         fail("test name", "a known test", name);
  endcase
endtask
