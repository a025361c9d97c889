// ============================================================================
// nvu_tb_e2e_marker.sv : payload after no-payload frames, slips at the RMARKER
// ============================================================================
// Included in the test class of nvu_tb_e2e after nvu_tb_e2e_ranges.sv.

localparam longint MARKER_SAMPLE_MOD = 64'h2_0000_0000;
localparam int     MARKER_NEAR       = 16;

// ============================================================================
// Receptions with and without payload
// ============================================================================
// +frames=N receptions without a reset between them, the first without
// payload and the second with, then a random mix. A reception with payload
// carries 8 to 60 octets at a random rate. Each frame is committed with its
// own MODE.PAYLOAD and sent at an offset drawn from +lo=N to +hi=N ppm.
// Every frame must be received, with its payload where it has one, and
// RX_TS within the bound of check_rx.
task automatic test_payload_mix();
  data_result_t d;
  longint       rmarker;
  int           frames;
  int           after_none;
  int           with_payload;
  int           previous;
  real          low;
  real          high;

  if (!$value$plusargs("frames=%d", frames)) frames = 12;
  if (!$value$plusargs("lo=%f", low)) low = -20.0;
  if (!$value$plusargs("hi=%f", high)) high = 20.0;
  if (!$value$plusargs("sigma=%f", noise_sigma)) noise_sigma = 2.0;
  draw_payload(-1);
  data_setup("payload_mix");
  after_none = 0;
  previous   = 1;

  for (int k = 0; k < frames; k++) begin
    string label;
    real   ppm;
    label = $sformatf("mix%0d", k);
    with_payload = (k < 2) ? k : int'($urandom_range(1));
    rate_high = with_payload ? int'($urandom_range(1)) : 0;
    draw_payload(with_payload ? int'($urandom_range(60, 8)) : -1);
    mode_name = data_mode();
    configure_data(ANCHOR);
    configure_data(TAG);
    wr(TAG, NVU_REG_SFD_CFG, SFD_RULE_SOFT);
    if (with_payload) load_payload(ANCHOR);

    ppm = low + (high - low) * real'($urandom_range(10000)) / 10000.0;
    ranges_channel(ppm, label);
    data_frame(label, d, rmarker);
    ranges_data_check(d, rmarker, label);
    if (with_payload && !previous) after_none++;
    $display("%s: %s%s", label, with_payload ? "payload" : "no payload",
             (k == 0) ? "" : (previous ? " after payload" : " after no payload"));
    previous = with_payload;
    settle_reception(d.done);
  end

  check_true("payload_mix: receptions with payload right after one without", after_none >= 2,
             $sformatf("%0d", after_none));
endtask

// ============================================================================
// Slip geometry at the RMARKER
// ============================================================================
typedef struct {
  string  kind;
  longint sample;
  bit     skip;
  longint prior;
  longint marker;
  longint arrive;
  longint near_distance;
  longint near_span;
  bit     near_found;
} marker_geometry_t;

function automatic longint marker_diff(longint a, longint b);
  longint r;
  r = (a - b) % MARKER_SAMPLE_MOD;
  if (r < 0) r += MARKER_SAMPLE_MOD;
  return (r >= MARKER_SAMPLE_MOD / 2) ? r - MARKER_SAMPLE_MOD : r;
endfunction

// Geometry of the slip of the tag's last reception that lies nearest its
// RMARKER, from the slips and the sfd_rmarker values seen at nvu_top:
//   at_marker    the slip's first sample is the RMARKER sample, which it moved
//   inside_cycle before the RMARKER in its cycle, moved it
//   after_cycle  after the RMARKER in its cycle, left it
//   next_sample  the sample after the RMARKER, left it
//   inside       an earlier cycle, moved it
//   after        a later cycle, left it
// each prefixed by the direction. A slip before the commit is not named,
// because the commit value already holds it.
function automatic void marker_geometry(string label, output marker_geometry_t g);
  longint best;
  longint commit_cycle;
  longint confirm_cycle;
  longint commit_marker;

  g.kind          = "none";
  g.sample        = -1;
  g.skip          = 1'b0;
  g.prior         = -1;
  g.marker        = -1;
  g.arrive        = 0;
  g.near_distance = 0;
  g.near_span     = 0;
  g.near_found    = 1'b0;
  if (!device[1].dut.u_marker_trace.confirm_seen) begin
    g.kind = "no_confirm";
    return;
  end
  commit_cycle  = device[1].dut.u_marker_trace.commit_cycle;
  confirm_cycle = device[1].dut.u_marker_trace.confirm_cycle;
  commit_marker = device[1].dut.u_marker_trace.commit_marker;
  g.marker      = device[1].dut.u_marker_trace.confirm_marker;

  // every slip up to the confirm on the delayed stream at the same sample
  for (int i = 0; i < device[1].dut.u_marker_trace.slip_count; i++) begin
    bit found;
    found = 1'b0;
    if (device[1].dut.u_marker_trace.slip_cycle[i] > confirm_cycle) continue;
    for (int j = 0; j < device[1].dut.u_marker_trace.delayed_count; j++)
      if (device[1].dut.u_marker_trace.delayed_sample[j]
          == device[1].dut.u_marker_trace.slip_sample[i]
          && device[1].dut.u_marker_trace.delayed_skip[j]
          == device[1].dut.u_marker_trace.slip_skip[i])
        found = 1'b1;
    check_true({label, ": slip on the delayed stream at the sample of the command"}, found,
               $sformatf("slip %0d at sample %0d missing", i,
                         device[1].dut.u_marker_trace.slip_sample[i]));
  end

  // the slip nearest the committed RMARKER, for the aim of the next frame
  best = -1;
  for (int i = 0; i < device[1].dut.u_marker_trace.slip_count; i++) begin
    longint distance;
    distance = marker_diff(device[1].dut.u_marker_trace.slip_sample[i], commit_marker);
    if (!g.near_found || (distance < 0 ? -distance : distance)
                         < (g.near_distance < 0 ? -g.near_distance : g.near_distance)) begin
      g.near_found    = 1'b1;
      g.near_distance = distance;
      g.near_span     = marker_diff(device[1].dut.u_marker_trace.slip_sample[i],
                                    device[1].dut.u_marker_trace.acc_sample);
      best            = i;
    end
  end
  if (best < 0) return;

  g.sample = device[1].dut.u_marker_trace.slip_sample[best];
  g.skip   = device[1].dut.u_marker_trace.slip_skip[best];
  g.arrive = device[1].dut.u_marker_trace.slip_cycle[best] - commit_cycle;
  if (device[1].dut.u_marker_trace.slip_cycle[best] <= commit_cycle) begin
    g.kind = "before_commit";
    return;
  end

  // one slip at most between commit and confirm, so the marker moved by it alone
  begin
    longint distance;
    longint moved;
    bit     same_cycle;
    bit     covered;
    g.prior    = (device[1].dut.u_marker_trace.slip_cycle[best] > confirm_cycle)
                 ? g.marker : device[1].dut.u_marker_trace.slip_marker[best];
    distance   = marker_diff(g.sample, g.prior);
    moved      = marker_diff(g.marker, g.prior);
    same_cycle = (marker_diff(g.sample >> 3, g.prior >> 3) == 0)
                 || (marker_diff(g.sample >> 3, g.marker >> 3) == 0);
    covered    = (distance <= 0);
    check_true({label, ": a slip at or before the RMARKER moves sfd_rmarker by one sample, a later one leaves it"},
               (device[1].dut.u_marker_trace.slip_cycle[best] > confirm_cycle && !covered)
               || moved == (covered ? (g.skip ? -1 : 1) : 0),
               $sformatf("slip at %0d (%s), sfd_rmarker %0d before, %0d at the confirm",
                         g.sample, g.skip ? "SKIP" : "REPEAT", g.prior, g.marker));
    if (covered && distance == 0) g.kind = "at_marker";
    else if (covered && same_cycle) g.kind = "inside_cycle";
    else if (covered) g.kind = "inside";
    else if (distance == 1) g.kind = "next_sample";
    else if (same_cycle) g.kind = "after_cycle";
    else g.kind = "after";
    g.kind = {g.skip ? "skip_" : "repeat_", g.kind};
  end
endfunction

// Every slip of the tag's last reception as its sample less the marker, S or R
function automatic string slip_offsets(longint marker);
  string text;
  text = "";
  for (int i = 0; i < device[1].dut.u_marker_trace.slip_count; i++)
    text = {text, (i == 0) ? "" : ",",
            $sformatf("%0d%s", marker_diff(device[1].dut.u_marker_trace.slip_sample[i], marker),
                      device[1].dut.u_marker_trace.slip_skip[i] ? "S" : "R")};
  return (text == "") ? "-" : text;
endfunction

// ============================================================================
// RMARKER lane
// ============================================================================
// The windows of N = 508 lie on a grid of 4-sample code slots, and each slot
// of the receiver starts on lane 0 or 4, so sfd_rmarker less the true
// arrival of the path is c less a part of a slot, for a constant c of the run
// while no slip moves the marker before the commit. Each frame narrows the
// range of c, and a frame whose marker would fall on the unwanted lane has
// its path moved by 4 samples before its first sample reaches the channel.
real marker_grid_low  = -1.0e9;
real marker_grid_high = 1.0e9;

function automatic real marker_arrival(longint rmarker);
  real units;
  units = arrival(ANCHOR, rmarker, 0) / 128.0;
  return units - real'(MARKER_SAMPLE_MOD) * $floor(units / real'(MARKER_SAMPLE_MOD));
endfunction

function automatic void learn_marker_grid(longint marker, longint rmarker);
  real arrival_sample;
  real offset;
  arrival_sample = marker_arrival(rmarker);
  offset = real'(marker_diff(marker, longint'($floor(arrival_sample))))
           - (arrival_sample - $floor(arrival_sample));
  if (offset > marker_grid_high || offset + 4.0 < marker_grid_low) begin
    marker_grid_low  = offset;
    marker_grid_high = offset + 4.0;
  end else begin
    if (offset > marker_grid_low) marker_grid_low = offset;
    if (offset + 4.0 < marker_grid_high) marker_grid_high = offset + 4.0;
  end
endfunction

// A data frame as data_frame sends it, with the RMARKER steered to lane
// want_lane (0 or 4, -1 leaves it)
task automatic marker_frame(string label, int want_lane, output data_result_t r,
                            output longint rmarker);
  start_rx(TAG);
  send_frame(ANCHOR, data_lead(), rmarker);
  if (want_lane >= 0 && marker_grid_high - marker_grid_low <= 4.001) begin
    real    guess;
    longint slot;
    guess = marker_arrival(rmarker) + 0.5 * (marker_grid_low + marker_grid_high);
    slot  = longint'($floor(guess / 4.0));
    if (4 * (slot % 2) != want_lane) begin
      path_delay[0] += (path_delay[0] < 20.0) ? 4.0 : -4.0;
      apply_channel(ANCHOR, 1'b1);
      trace($sformatf("#steer %s delay0 %.9g", label, path_delay[0]));
    end
  end
  finish_data_frame(label, rmarker, r);
endtask

// ============================================================================
// Slips at the RMARKER
// ============================================================================
// Frames with a 24-octet payload (+len=N) whose offset is aimed so that a
// slip falls on or next to the RMARKER. The first frame of each sign runs at
// +lo=N ppm. Each later one moves the aim by 0.8 of the step that the
// distance of the nearest slip from the committed RMARKER of the last frame
// of its sign asks, at the drift rate since the first CIR sample, with a
// dither of +-0.02 ppm. The signs alternate while both have geometries still
// wanted, and +sign=1 or -1 fixes one. The test stops once every wanted
// geometry has been hit, or after +frames=N frames, and fails when a
// geometry was hit fewer times than +need_<kind>=N asks. Every frame must be
// received with its payload, RX_TS (and STS_TS) within +tol=N of the truth.
task automatic test_marker_slip();
  data_result_t     d;
  marker_geometry_t g;
  longint           rmarker;
  int               frames;
  int               length;
  int               sign_fixed;
  int               value;
  real              low;
  real              aim [2];
  int               hits [string];
  int               need [string];
  string            kinds [$];

  if (!$value$plusargs("frames=%d", frames)) frames = 40;
  if (!$value$plusargs("lo=%f", low)) low = 30.2;
  if (!$value$plusargs("sign=%d", sign_fixed)) sign_fixed = 0;
  if (!$value$plusargs("sigma=%f", noise_sigma)) noise_sigma = 0.7;
  if (!$value$plusargs("rate=%d", rate_high)) rate_high = 0;
  if (!$value$plusargs("len=%d", length)) length = 24;
  if ($value$plusargs("sts=%d", value)) sts_segs = value;
  kinds = '{"skip_at_marker", "skip_inside_cycle", "skip_next_sample", "skip_after_cycle",
            "repeat_at_marker", "repeat_inside_cycle", "repeat_next_sample",
            "repeat_after_cycle"};
  foreach (kinds[i]) begin
    string plusarg;
    plusarg = {"need_", kinds[i], "=%d"};
    need[kinds[i]] = $value$plusargs(plusarg, value) ? value : 0;
    hits[kinds[i]] = 0;
  end
  aim[0] = low;
  aim[1] = low;
  draw_payload(length);
  data_setup("marker_slip");
  wr(TAG, NVU_REG_SFD_CFG, SFD_RULE_SOFT);

  for (int k = 0; k < frames; k++) begin
    string label;
    real   ppm;
    real   magnitude;
    int    side;
    int    want_lane;
    int    target;
    bit    wanted [2];

    // signs with a geometry still wanted: SKIPs at positive offsets
    wanted = '{1'b0, 1'b0};
    foreach (kinds[i])
      if (hits[kinds[i]] < need[kinds[i]]) wanted[kinds[i].substr(0, 3) == "skip" ? 0 : 1] = 1'b1;
    if (sign_fixed > 0) wanted[1] = 1'b0;
    if (sign_fixed < 0) wanted[0] = 1'b0;
    if (!wanted[0] && !wanted[1]) break;
    side = (wanted[0] && wanted[1]) ? k % 2 : (wanted[0] ? 0 : 1);

    // a slip on a lane-0 marker for at_marker, on the lane-4 marker's cycle for inside_cycle
    want_lane = -1;
    target    = 0;
    if (hits[{side ? "repeat" : "skip", "_at_marker"}]
        < need[{side ? "repeat" : "skip", "_at_marker"}])
      want_lane = 0;
    else if (hits[{side ? "repeat" : "skip", "_inside_cycle"}]
             < need[{side ? "repeat" : "skip", "_inside_cycle"}]) begin
      want_lane = 4;
      target    = -4;
    end

    magnitude = aim[side] + (real'($urandom_range(400)) - 200.0) / 10000.0;
    ppm = side ? -magnitude : magnitude;
    label = $sformatf("marker%0d", k);
    ranges_channel(ppm, label);
    draw_payload(payload_len);
    load_payload(ANCHOR);
    marker_frame(label, want_lane, d, rmarker);
    ranges_data_check(d, rmarker, label);
    check_ts_truth(d, rmarker, label);
    if (sts_segs != 0) check_sts_rx(ANCHOR, rmarker, d, label);

    marker_geometry(label, g);
    if (hits.exists(g.kind)) hits[g.kind]++;
    if (device[1].dut.u_marker_trace.commit_seen)
      learn_marker_grid(device[1].dut.u_marker_trace.commit_marker, rmarker);
    trace($sformatf("#marker %s kind %s ppm %.4f slip %0d skip %0d before %0d marker %0d arrive %0d distance %0d span %0d events %0h slips %s",
                    label, g.kind, ppm, g.sample, g.skip, g.prior, g.marker, g.arrive,
                    g.near_distance, g.near_span, d.events, slip_offsets(g.marker)));
    $display("%s: %.4f ppm, geometry %s, slip at %0d, RMARKER %0d before the slip and %0d at the confirm, nearest slip %0d samples from the commit value",
             label, ppm, g.kind, g.sample, g.prior, g.marker, g.near_distance);

    // the slip moves by the drift rate times the span per ppm
    if (g.near_found && g.near_span > 0) begin
      real step;
      step = 0.8 * real'(g.near_distance - target) * magnitude / real'(g.near_span);
      if (step > 0.5) step = 0.5;
      if (step < -0.5) step = -0.5;
      aim[side] = magnitude + step;
    end
    settle_reception(d.done);
  end

  foreach (kinds[i]) begin
    $display("marker_slip: %0d frames with geometry %s, %0d wanted", hits[kinds[i]], kinds[i],
             need[kinds[i]]);
    if (need[kinds[i]] > 0)
      check_true({"marker_slip: frames with geometry ", kinds[i]},
                 hits[kinds[i]] >= need[kinds[i]],
                 $sformatf("%0d of %0d", hits[kinds[i]], need[kinds[i]]));
  end
endtask
