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

// Conditions of the multipath tests, from +sigma=N (noise in LSB, 0.5
// unless given), +level=N (noise-free preamble peak in LSB, or the strongest
// path at 40 LSB when absent), +early=1 (the preamble starts one acquisition
// round plus 60 to 100 cycles after the receive start, otherwise after the
// bench's lead of two rounds), +angle=N (angle of arrival within +-N
// degrees, otherwise +-60) and +comparable=1.
// Paths of comparable strength can move the strongest template pair to
// another path, so +comparable=1 accepts the RMARKER on any path and an
// abandon at the re-centre limit, as the NVU-1 SFD Unit Specification,
// section 5.4, allows. A genuine template must still find a path, so the
// abandons of a frame may not outnumber its re-centres.
real paths_level      = 0.0;
int  paths_early      = 0;
real paths_angle      = -1.0;
int  paths_comparable = 0;

function automatic void paths_conditions();
  if (!$value$plusargs("sigma=%f", noise_sigma)) noise_sigma = 0.5;
  if (!$value$plusargs("level=%f", paths_level)) paths_level = 0.0;
  if (!$value$plusargs("early=%d", paths_early)) paths_early = 0;
  if (!$value$plusargs("angle=%f", paths_angle)) paths_angle = -1.0;
  if (!$value$plusargs("comparable=%d", paths_comparable)) paths_comparable = 0;
  angle_fixed[ANCHOR] = (paths_angle >= 0.0);
  rmarker_any_path    = (paths_comparable != 0);
endfunction

// Bench settings that outlive a multipath test
function automatic void paths_restore();
  cfo_hold            = 0;
  angle_fixed[ANCHOR] = 1'b0;
  rmarker_any_path    = 1'b0;
endfunction

// Largest magnitude of the noise-free preamble at antenna 0 over one symbol,
// every path with its gain and phase, on the sample grid at the detection
// check. The carrier rotation turns the whole sum, so it does not change it.
function automatic real paths_peak();
  real sum_i [];
  real sum_q [];
  real best;
  sum_i = new[symbol()];
  sum_q = new[symbol()];
  foreach (sum_i[n]) begin
    sum_i[n] = 0.0;
    sum_q[n] = 0.0;
  end
  for (int p = 0; p < path_count; p++) begin
    real position;
    position = path_fraction(0, 1'b1) + path_delay[p] - path_delay[0];
    for (int i = 0; i < lc(); i++) begin
      int element;
      element = (code_words[2*i+:2] == 2'b01) ? 1 : (code_words[2*i+:2] == 2'b11) ? -1 : 0;
      if (element != 0)
        for (int period = -1; period <= 1; period++) begin
          real centre;
          int  first;
          int  last;
          centre = position + real'(spread() * i + period * symbol());
          first  = int'($ceil(centre - 8.0));
          last   = int'($floor(centre + 8.0));
          if (first < 0) first = 0;
          if (last > symbol() - 1) last = symbol() - 1;
          for (int n = first; n <= last; n++) begin
            real shape;
            shape = real'(element) * path_gain[p] * air[0].chan.pulse_shape(real'(n) - centre);
            sum_i[n] += shape * $cos(path_phase[p]);
            sum_q[n] += shape * $sin(path_phase[p]);
          end
        end
    end
  end
  best = 0.0;
  foreach (sum_i[n]) if (sum_i[n] * sum_i[n] + sum_q[n] * sum_q[n] > best * best)
    best = $sqrt(sum_i[n] * sum_i[n] + sum_q[n] * sum_q[n]);
  return best;
endfunction

// Scale every path so that the noise-free preamble peak is paths_level, and
// pick the CIR shift for the strongest path that results
function automatic void scale_paths(string label);
  real factor;
  if (paths_level <= 0.0) return;
  factor = paths_level / paths_peak();
  for (int p = 0; p < path_count; p++) path_gain[p] *= factor;
  amplitude = path_gain[strongest_path()];
  pick_shift();
  $display("%s: noise-free preamble peak %.1f LSB, pulse of the strongest path %.1f LSB", label,
           paths_level, amplitude);
endfunction

// Antenna phases and the angle of arrival, drawn within +-paths_angle when
// that is set, then both links
function automatic void paths_apply();
  if (paths_angle >= 0.0)
    link_angle[ANCHOR] = paths_angle * (2.0 * real'($urandom_range(2000)) / 2000.0 - 1.0);
  apply_channel(ANCHOR);
  apply_channel(TAG);
endfunction

// A frame whose preamble reaches the tag's ADC port over path 0 one
// acquisition round plus 60 to 100 cycles after the receive start
task automatic early_frame(string label, output rx_result_t r, output longint rmarker);
  longint hunt;
  longint start;
  start_hunt(hunt);
  start = longint'(round_samples()) + 8 * longint'($urandom_range(100, 60))
          + longint'($urandom_range(7));
  send_at_hunt_sample(hunt, start, rmarker);
  trace($sformatf("#send %s %0d hunt %0d start %0d", label, rmarker, hunt, start));
  fork
    check_tx(ANCHOR, rmarker);
    collect_rx(TAG, rx_limit(), r);
  join
endtask

// A reception without payload at the present channel, checked by check_rx.
// The lead ahead of the preamble is too short and quiet for a noise
// detection at these settings, so an abandon is a genuine path refused,
// unless +comparable=1 allows it at the re-centre limit.
task automatic paths_frame(string label);
  rx_result_t  r;
  longint      rmarker;
  logic [31:0] det_stat;
  if (paths_early != 0) early_frame(label, r, rmarker);
  else one_frame(label, rx_limit(), r, rmarker);
  rd(TAG, NVU_REG_DET_STAT, det_stat);
  check_rx(TAG, ANCHOR, rmarker, r, label);
  if (paths_comparable == 0)
    check_eq({label, ": DET_STAT abandons of the genuine path"}, 0, longint'(det_stat[15:8]));
  else
    check_true({label, ": DET_STAT abandons only at the re-centre limit, no more than re-centres"},
               det_stat[15:8] <= det_stat[7:0],
               $sformatf("%0d abandons, %0d re-centres", det_stat[15:8], det_stat[7:0]));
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
// path's 40 LSB before any scaling to a level. Channel fixed has the phases
// 0.96, 5.95 and 5.70 rad, the others random phases.
//   fixed  0.6, 1.0 and 0.5 at 0, 8.599 and 15.241 samples
//   three  0.796, 1.0 and 0.846 at 0, 5.607 and 15.928 samples
//   four   0.580, 0.852, 0.855 and 1.0 at 0, 3.884, 6.385 and 11.628 samples
//   close  0.817, 0.720, 1.0 and 0.651 at 0, 4.400, 7.203 and 9.797 samples
//   six    1.000, 0.865, 0.749, 0.954, 0.863 and 0.789 at 0, 2.413, 5.132,
//          7.291, 10.319 and 15.501 samples
//   seven  0.693, 0.807, 0.689, 0.801, 1.000, 0.725 and 0.885 at 0, 2.142,
//          4.525, 7.300, 9.674, 11.725 and 14.769 samples
function automatic void fixed_paths(string name);
  real delays[PATHS];
  real gains[PATHS];
  case (name)
    "three": begin
      path_count = 3;
      delays     = '{0.0, 5.607, 15.928, 0.0, 0.0, 0.0, 0.0, 0.0};
      gains      = '{0.796, 1.0, 0.846, 0.0, 0.0, 0.0, 0.0, 0.0};
    end
    "four": begin
      path_count = 4;
      delays     = '{0.0, 3.884, 6.385, 11.628, 0.0, 0.0, 0.0, 0.0};
      gains      = '{0.580, 0.852, 0.855, 1.0, 0.0, 0.0, 0.0, 0.0};
    end
    "close": begin
      path_count = 4;
      delays     = '{0.0, 4.400, 7.203, 9.797, 0.0, 0.0, 0.0, 0.0};
      gains      = '{0.817, 0.720, 1.0, 0.651, 0.0, 0.0, 0.0, 0.0};
    end
    "six": begin
      path_count = 6;
      delays     = '{0.0, 2.413, 5.132, 7.291, 10.319, 15.501, 0.0, 0.0};
      gains      = '{1.0, 0.865, 0.749, 0.954, 0.863, 0.789, 0.0, 0.0};
    end
    "seven": begin
      path_count = 7;
      delays     = '{0.0, 2.142, 4.525, 7.300, 9.674, 11.725, 14.769, 0.0};
      gains      = '{0.693, 0.807, 0.689, 0.801, 1.0, 0.725, 0.885, 0.0};
    end
    "fixed": begin
      path_count = 3;
      delays     = '{0.0, 8.599, 15.241, 0.0, 0.0, 0.0, 0.0, 0.0};
      gains      = '{0.6, 1.0, 0.5, 0.0, 0.0, 0.0, 0.0, 0.0};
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

// The fixed channel +channel=NAME (fixed unless given), all paths moved so
// that the strongest lies at fraction +fraction=N of a sample at the
// detection check, 0.5 unless given, or a random fraction in every frame
// with a negative N, under the conditions of paths_conditions.
// With +held=1 CFO_CFG.HOLD keeps the NCO at 0 on a channel at 0 ppm,
// otherwise the loop runs on a channel at +ppm=N. +frames=N frames, each
// with new antenna phases and delays. Every frame must be received as
// paths_frame judges it. +sfdtrace=1 traces the SFD ports and the correlator
// stream.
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
  paths_conditions();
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
    scale_paths(label);
    if (k > 0 || paths_level > 0.0) paths_setup(held);
    paths_apply();
    set_frame_reference(TAG, now_units(TAG));
    trace_channel(label);
    if (sfd_trace != 0) sfd_trace_on(1'b1);
    paths_frame(label);
    if (sfd_trace != 0) sfd_trace_on(1'b0);
  end
  paths_restore();
endtask

// ============================================================================
// Random multipath channels
// ============================================================================
// +frames=N channels within 16 samples with paths at least 2 samples apart,
// the strongest at 40 LSB before any scaling and drawn among them, at a
// random fraction of a sample at the detection check, exactly 0.5 in every
// other frame.
// +channel=few (the default) draws 2 to 4 paths, the first at 0.5 to 0.9 of
// the strongest and the others at 0.3 to 0.9, closed loop at offsets within
// +-+span=N ppm (20 unless given). +channel=many draws 7, 6 and 5 paths in
// turn, from +paths=N on (7 unless given), every path at 0.6 to 0.999 of
// the strongest, and alternates between CFO_CFG.HOLD with NCO_INIT = 0 on a
// channel at 0 ppm and the closed loop within the span, held first.
// Conditions as paths_conditions gives them. Every frame must be
// received as paths_frame judges it. +sfdtrace=1 traces the SFD ports and
// the correlator stream.
task automatic test_paths_random();
  int    frames;
  int    sfd_trace;
  int    most;
  real   span;
  string kind;

  if (!$value$plusargs("frames=%d", frames)) frames = 4;
  if (!$value$plusargs("span=%f", span)) span = 20.0;
  if (!$value$plusargs("sfdtrace=%d", sfd_trace)) sfd_trace = 0;
  if (!$value$plusargs("channel=%s", kind)) kind = "few";
  if (!$value$plusargs("paths=%d", most)) most = 7;
  if (kind != "few" && kind != "many") $fatal(1, "paths_random: no channel %s", kind);
  paths_conditions();
  pick_shift();
  draw_antenna_delays();
  draw_channel(1, 0.0);
  for (int d = 0; d < 2; d++) check_time_base(d);
  paths_setup(0);

  for (int k = 0; k < frames; k++) begin
    string label;
    int    strongest;
    int    held;
    real   fraction;
    label = $sformatf("multi%0d", k);
    held  = (kind == "many" && k % 2 == 0);

    // path count and delays
    if (kind == "many") begin
      path_count = most - k % 3;
      if (path_count < 5) path_count += 3;
    end else path_count = 2 + (k + $urandom_range(2)) % 3;
    strongest = $urandom_range(path_count - 1);
    path_delay[0] = 2.0;
    for (int p = 1; p < path_count; p++) begin
      real room;
      room = 16.0 - (path_delay[p-1] - 2.0) - 2.0 * real'(path_count - p);
      path_delay[p] = path_delay[p-1] + 2.0 + room * real'($urandom_range(1000)) / 1000.0
                    / real'(path_count - p);
    end

    // amplitudes and phases
    for (int p = 0; p < path_count; p++) begin
      if (kind == "many") path_gain[p] = amplitude * real'($urandom_range(999, 600)) / 1000.0;
      else path_gain[p] = amplitude * real'($urandom_range(900, 300)) / 1000.0;
      path_phase[p] = 6.2831853 * real'($urandom_range(999)) / 1000.0;
    end
    if (kind == "few" && strongest != 0)
      path_gain[0] = amplitude * real'($urandom_range(900, 500)) / 1000.0;
    path_gain[strongest] = amplitude;

    // offset and placement
    fraction   = (k % 2 == 0) ? 0.5 : real'($urandom_range(999)) / 1000.0;
    offset_ppm = span * (2.0 * real'($urandom_range(1000)) / 1000.0 - 1.0);
    if (held) offset_ppm = 0.0;
    place_path(strongest, fraction);
    scale_paths(label);
    if (kind == "many" || paths_level > 0.0) paths_setup(held);
    paths_apply();
    set_frame_reference(TAG, now_units(TAG));
    trace_channel(label);
    if (sfd_trace != 0) sfd_trace_on(1'b1);
    paths_frame(label);
    if (sfd_trace != 0) sfd_trace_on(1'b0);
  end
  paths_restore();
endtask
