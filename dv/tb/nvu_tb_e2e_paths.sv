// ============================================================================
// nvu_tb_e2e_paths.sv : loop gain and multipath reception tests
// ============================================================================

// ============================================================================
// Shared steps
// ============================================================================
localparam int GAIN_PAIRS = 6;

// Legal CFO_CFG gains other than the defaults, the field maxima last
function automatic int gain_kp(int index);
  case (index % GAIN_PAIRS)
    0:       return 2;
    1:       return 2;
    2:       return 2;
    3:       return 3;
    4:       return 6;
    default: return 15;
  endcase
endfunction

function automatic int gain_ki(int index);
  case (index % GAIN_PAIRS)
    0:       return 4;
    1:       return 5;
    2:       return 6;
    3:       return 5;
    4:       return 12;
    default: return 15;
  endcase
endfunction

// Samples from the first look of the detection check to the RMARKER, about:
// half an acquisition round after the first full one, the coarse symbols,
// the settling time and SYMS = 7 template symbols
function automatic longint check_lead();
  int symbols;
  symbols = 3 * acq_m / 2 + coarse_symbols() + (8 * REFERENCE_CYCLES) / symbol() + 7;
  return shr_samples() - longint'(symbols) * symbol();
endfunction

// Fraction of a sample at which a path reaches the tag's sample grid at the
// RMARKER, or with at_check set at the detection check, which lies earlier
// by the drift of check_lead samples. The RMARKER is a whole sample, so the
// fraction holds for every frame.
function automatic real path_fraction(int path, bit at_check = 1'b0);
  real position;
  position = arrival(ANCHOR, 0, path) / 128.0;
  if (at_check) position += link_ppm(ANCHOR) * 1e-6 * real'(check_lead());
  return position - $floor(position);
endfunction

// Move every path by the same amount so that one of them lies at the
// fraction at the detection check
function automatic void place_path(int path, real fraction);
  real shift;
  shift = fraction - path_fraction(path, 1'b1);
  shift = shift - $floor(shift);
  for (int p = 0; p < path_count; p++) path_delay[p] += shift;
endfunction

// A reception without payload at the present channel, checked by check_rx.
// The lead ahead of the preamble is too short and quiet for a noise
// detection at these settings, so an abandon is a genuine path refused.
task automatic paths_frame(string label);
  rx_result_t  r;
  longint      rmarker;
  logic [31:0] det_stat;
  one_frame(label, rx_limit(), r, rmarker);
  rd(TAG, NVU_REG_DET_STAT, det_stat);
  check_rx(TAG, ANCHOR, rmarker, r, label);
  check_eq({label, ": DET_STAT abandons of the genuine path"}, 0, longint'(det_stat[15:8]));
  $display("%s: %0d paths, strongest at fraction %.3f at the check and %.3f at the RMARKER, %.3f ppm, events 0x%0h, DET_STAT 0x%04h",
           label, path_count, path_fraction(strongest_path(), 1'b1),
           path_fraction(strongest_path()), link_ppm(ANCHOR), r.events, det_stat[15:0]);
  settle_reception(r.done);
endtask

// Tag set-up of the multipath tests: soft SFD rule, DET_CFG at its reset
// value and a frame timeout, closed loop or held at NCO_INIT = 0
task automatic paths_setup(int held);
  cfo_hold = held;
  configure(ANCHOR);
  configure(TAG, 0, 0, 0, frame_lead() + frame_cycles() + 2000, 0);
  wr(TAG, NVU_REG_SFD_CFG, SFD_RULE_SOFT);
  wr(TAG, NVU_REG_DET_CFG, 32'd0);
  wr(TAG, NVU_REG_CTRL, 32'(1 << NVU_CTRL_COMMIT));
endtask

// ============================================================================
// Data loop at CFO_CFG gains other than the defaults
// ============================================================================
// Frames with a payload of +len=N octets (64 unless given) under the soft SFD
// rule, at offsets drawn from +lo=N to +hi=N ppm, noise +sigma=N at amplitude
// 40 and one path. Frame k runs with gain pair k of the table above, or every
// frame with +kp=N and +ki=N. Every frame must be received with its payload
// and the timestamp and offset of check_rx. A #gains line gives the pair of
// each frame to the data-loop replay.
task automatic test_loop_gains();
  data_result_t d;
  longint       rmarker;
  int           frames;
  int           length;
  int           fixed_kp;
  int           fixed_ki;
  real          low;
  real          high;

  if (!$value$plusargs("frames=%d", frames)) frames = GAIN_PAIRS;
  if (!$value$plusargs("lo=%f", low)) low = -27.0;
  if (!$value$plusargs("hi=%f", high)) high = 37.0;
  if (!$value$plusargs("sigma=%f", noise_sigma)) noise_sigma = 1.5;
  if (!$value$plusargs("rate=%d", rate_high)) rate_high = 0;
  if (!$value$plusargs("len=%d", length)) length = 64;
  if (!$value$plusargs("kp=%d", fixed_kp)) fixed_kp = 0;
  if (!$value$plusargs("ki=%d", fixed_ki)) fixed_ki = 0;
  draw_payload(length);
  data_setup("loop_gains");
  wr(TAG, NVU_REG_SFD_CFG, SFD_RULE_SOFT);

  for (int k = 0; k < frames; k++) begin
    string label;
    int    kp;
    int    ki;
    real   ppm;
    kp    = (fixed_kp != 0) ? fixed_kp : gain_kp(k);
    ki    = (fixed_ki != 0) ? fixed_ki : gain_ki(k);
    ppm   = low + (high - low) * real'($urandom_range(100000)) / 100000.0;
    label = $sformatf("gains%0d", k);
    ranges_channel(ppm, label);
    wr(TAG, NVU_REG_CFO_CFG, (32'(ki) << 20) | (32'(kp) << 16) | 32'(cfo_scale()));
    wr(TAG, NVU_REG_CTRL, 32'(1 << NVU_CTRL_COMMIT));
    trace($sformatf("#gains %s kp %0d ki %0d", label, kp, ki));
    draw_payload(payload_len);
    load_payload(ANCHOR);
    data_frame(label, d, rmarker);
    $display("%s: KP %0d, KI %0d, RX_INFO 0x%05h", label, kp, ki, d.rx_info[19:0]);
    ranges_data_check(d, rmarker, label);
    settle_reception(d.done);
  end
endtask

// ============================================================================
// Fixed multipath channels
// ============================================================================
// Paths of a fixed channel, from 2.0 samples on, amplitudes of the strongest
// path's 40 LSB. Channel fixed has the phases 0.96, 5.95 and 5.70 rad, the
// others random phases.
//   fixed  0.6, 1.0 and 0.5 at 0, 8.599 and 15.241 samples
//   three  0.796, 1.0 and 0.846 at 0, 5.607 and 15.928 samples
//   four   0.580, 0.852, 0.855 and 1.0 at 0, 3.884, 6.385 and 11.628 samples
//   close  0.817, 0.720, 1.0 and 0.651 at 0, 4.400, 7.203 and 9.797 samples
function automatic void fixed_paths(string name);
  real delays[4];
  real gains[4];
  case (name)
    "three": begin
      path_count = 3;
      delays     = '{0.0, 5.607, 15.928, 0.0};
      gains      = '{0.796, 1.0, 0.846, 0.0};
    end
    "four": begin
      path_count = 4;
      delays     = '{0.0, 3.884, 6.385, 11.628};
      gains      = '{0.580, 0.852, 0.855, 1.0};
    end
    "close": begin
      path_count = 4;
      delays     = '{0.0, 4.400, 7.203, 9.797};
      gains      = '{0.817, 0.720, 1.0, 0.651};
    end
    "fixed": begin
      path_count = 3;
      delays     = '{0.0, 8.599, 15.241, 0.0};
      gains      = '{0.6, 1.0, 0.5, 0.0};
    end
    default: $fatal(1, "paths_fixed: no channel %s", name);
  endcase
  for (int p = 0; p < path_count; p++) begin
    path_delay[p] = 2.0 + delays[p];
    path_gain[p]  = gains[p] * amplitude;
    if (name != "fixed") path_phase[p] = 6.2831853 * real'($urandom_range(999)) / 1000.0;
  end
  if (name == "fixed") begin
    path_phase[0] = 0.96;
    path_phase[1] = 5.95;
    path_phase[2] = 5.70;
  end
endfunction

// The fixed channel +channel=NAME (fixed unless given), noise 0.5 LSB, all
// paths moved so that the strongest lies at fraction +fraction=N of a sample
// at the detection check, 0.5 unless given, or a random fraction in every
// frame with a negative N.
// With +held=1 CFO_CFG.HOLD keeps the NCO at 0 on a channel at 0 ppm,
// otherwise the loop runs on a channel at +ppm=N. +frames=N frames, each
// with new antenna phases and delays. Every frame must be received without
// an abandon. +sfdtrace=1 traces the SFD ports and the correlator stream.
task automatic test_paths_fixed();
  int    frames;
  int    held;
  int    sfd_trace;
  real   fraction;
  real   ppm;
  string name;

  if (!$value$plusargs("frames=%d", frames)) frames = 2;
  if (!$value$plusargs("held=%d", held)) held = 0;
  if (!$value$plusargs("fraction=%f", fraction)) fraction = 0.5;
  if (!$value$plusargs("ppm=%f", ppm)) ppm = 0.0;
  if (!$value$plusargs("channel=%s", name)) name = "fixed";
  if (!$value$plusargs("sfdtrace=%d", sfd_trace)) sfd_trace = 0;
  if (held != 0) ppm = 0.0;
  noise_sigma = 0.5;
  pick_shift();
  draw_antenna_delays();
  draw_channel(1, 0.0);
  for (int d = 0; d < 2; d++) check_time_base(d);
  paths_setup(held);

  for (int k = 0; k < frames; k++) begin
    string label;
    real   placed;
    label = $sformatf("paths%0d", k);
    if (k > 0) draw_antenna_delays();
    offset_ppm = ppm;
    fixed_paths(name);
    placed = (fraction < 0.0) ? real'($urandom_range(999)) / 1000.0 : fraction;
    place_path(strongest_path(), placed);
    if (k > 0) paths_setup(held);
    apply_channel(ANCHOR);
    apply_channel(TAG);
    set_frame_reference(TAG, now_units(TAG));
    trace_channel(label);
    if (sfd_trace != 0) sfd_trace_on(1'b1);
    paths_frame(label);
    if (sfd_trace != 0) sfd_trace_on(1'b0);
  end
  cfo_hold = 0;
endtask

// ============================================================================
// Random multipath channels
// ============================================================================
// +frames=N channels of 2 to 4 paths within 16 samples, at least 2 samples
// apart, the first at 0.5 to 0.9 of the strongest path's amplitude of 40 LSB
// and the others at 0.3 to 0.9. The strongest path is drawn among them and
// lies at a random fraction of a sample at the detection check, exactly 0.5
// in every other frame.
// Noise 0.5 LSB, closed loop at offsets within +-+span=N ppm (20 unless
// given). Every frame must be received without an abandon. +sfdtrace=1
// traces the SFD ports and the correlator stream.
task automatic test_paths_random();
  int  frames;
  int  sfd_trace;
  real span;

  if (!$value$plusargs("frames=%d", frames)) frames = 4;
  if (!$value$plusargs("span=%f", span)) span = 20.0;
  if (!$value$plusargs("sfdtrace=%d", sfd_trace)) sfd_trace = 0;
  noise_sigma = 0.5;
  pick_shift();
  draw_antenna_delays();
  draw_channel(1, 0.0);
  for (int d = 0; d < 2; d++) check_time_base(d);
  paths_setup(0);

  for (int k = 0; k < frames; k++) begin
    string label;
    int    strongest;
    real   fraction;
    label      = $sformatf("multi%0d", k);
    path_count = 2 + (k + $urandom_range(2)) % 3;
    strongest  = $urandom_range(path_count - 1);
    path_delay[0] = 2.0;
    for (int p = 1; p < path_count; p++) begin
      real room;
      room = 16.0 - (path_delay[p-1] - 2.0) - 2.0 * real'(path_count - p);
      path_delay[p] = path_delay[p-1] + 2.0 + room * real'($urandom_range(1000)) / 1000.0
                    / real'(path_count - p);
    end
    for (int p = 0; p < path_count; p++) begin
      path_gain[p]  = amplitude * real'($urandom_range(900, 300)) / 1000.0;
      path_phase[p] = 6.2831853 * real'($urandom_range(999)) / 1000.0;
    end
    if (strongest != 0) path_gain[0] = amplitude * real'($urandom_range(900, 500)) / 1000.0;
    path_gain[strongest] = amplitude;
    fraction   = (k % 2 == 0) ? 0.5 : real'($urandom_range(999)) / 1000.0;
    offset_ppm = span * (2.0 * real'($urandom_range(1000)) / 1000.0 - 1.0);
    place_path(strongest, fraction);
    apply_channel(ANCHOR);
    apply_channel(TAG);
    set_frame_reference(TAG, now_units(TAG));
    trace_channel(label);
    if (sfd_trace != 0) sfd_trace_on(1'b1);
    paths_frame(label);
    if (sfd_trace != 0) sfd_trace_on(1'b0);
  end
endtask
