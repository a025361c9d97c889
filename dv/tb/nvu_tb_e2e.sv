// ============================================================================
// nvu_tb_e2e.sv : two-device ranging bench through the channel
// ============================================================================

`timescale 1ns / 1ps

module nvu_tb_e2e;

  `include "nvu_params.vh"
  `include "nvu_regs.vh"
  `include "example_codes.svh"

  localparam real    CLK_HALF  = 8.0128;
  localparam longint TIME_MOD  = 64'h100_0000_0000;
  localparam longint TIME_HALF = 64'h80_0000_0000;
  localparam int     ANCHOR    = 0;
  localparam int     TAG       = 1;
  localparam int     PATHS     = 8;

  // ==========================================================================
  // Clock, resets and device ports
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n [2];

  always #(CLK_HALF) clk = ~clk;

  logic [15:0]  paddr    [2];
  logic         psel     [2];
  logic         penable  [2];
  logic         pwrite   [2];
  logic [31:0]  pwdata   [2];
  logic [ 3:0]  pstrb    [2];
  logic [ 2:0]  pprot    [2];
  logic [31:0]  prdata   [2];
  logic         pready   [2];
  logic         pslverr  [2];
  logic         irq      [2];
  logic [127:0] adc_i    [2];
  logic [127:0] adc_q    [2];
  logic [  9:0] afe_gain [2];
  logic         afe_rx_en[2];
  logic         afe_tx_en[2];
  logic [ 15:0] tx_pulse [2];

  real    ana_i     [2][NVU_CHAINS][NVU_LANES];
  real    ana_q     [2][NVU_CHAINS][NVU_LANES];
  longint ana_cycle [2];
  longint adc_cycle [2];

  // Reset falls after time zero, so every asynchronous reset sees an edge
  initial begin
    rst_n[ANCHOR] = 1'b1;
    rst_n[TAG]    = 1'b1;
    #1;
    rst_n[ANCHOR] = 1'b0;
    rst_n[TAG]    = 1'b0;
  end

  // ==========================================================================
  // Devices and their firmware
  // ==========================================================================
  for (genvar d = 0; d < 2; d++) begin : device
    nvu_top dut (
        .clk      (clk),
        .rst_n    (rst_n[d]),
        .paddr    (paddr[d]),
        .psel     (psel[d]),
        .penable  (penable[d]),
        .pwrite   (pwrite[d]),
        .pwdata   (pwdata[d]),
        .pstrb    (pstrb[d]),
        .pprot    (pprot[d]),
        .prdata   (prdata[d]),
        .pready   (pready[d]),
        .pslverr  (pslverr[d]),
        .irq      (irq[d]),
        .adc_i    (adc_i[d]),
        .adc_q    (adc_q[d]),
        .afe_gain (afe_gain[d]),
        .afe_rx_en(afe_rx_en[d]),
        .afe_tx_en(afe_tx_en[d]),
        .tx_pulse (tx_pulse[d])
    );

    nvu_peer_model fw (
        .clk    (clk),
        .irq    (irq[d]),
        .paddr  (paddr[d]),
        .psel   (psel[d]),
        .penable(penable[d]),
        .pwrite (pwrite[d]),
        .pwdata (pwdata[d]),
        .pstrb  (pstrb[d]),
        .pprot  (pprot[d]),
        .prdata (prdata[d]),
        .pready (pready[d]),
        .pslverr(pslverr[d])
    );
  end

  // ==========================================================================
  // Air: channel d carries the pulses of device d to the other device
  // ==========================================================================
  for (genvar d = 0; d < 2; d++) begin : air
    `include "nvu_rfe_defs.vh"

    nvu_channel_model #(
        .PATHS(PATHS)
    ) chan (
        .clk      (clk),
        .enable   (1'b1),
        .tx_pulse (tx_pulse[d]),
        .ana_i    (ana_i[d]),
        .ana_q    (ana_q[d]),
        .ana_cycle(ana_cycle[d])
    );

    nvu_adc_model #(
        .GAIN_LAT(NVU_AFE_GAIN_LAT)
    ) adc (
        .clk      (clk),
        .ana_i    (ana_i[d]),
        .ana_q    (ana_q[d]),
        .ana_cycle(ana_cycle[d]),
        .afe_gain (afe_gain[1-d]),
        .adc_i    (adc_i[1-d]),
        .adc_q    (adc_q[1-d]),
        .adc_cycle(adc_cycle[1-d])
    );
  end

  // ==========================================================================
  // Run context and checks
  // ==========================================================================
  string           test_name;
  string           seed_name;
  string           out_dir;
  string           mode_name = "-";
  int              error_count = 0;
  int              check_count = 0;
  longint unsigned watchdog_limit = 2_000_000;
  longint unsigned abs_cycle = 0;
  int              trace_fd = 0;
  int              failures_fd = 0;

  function automatic void fail(string what, string expected, string seen);
    error_count++;
    if (error_count <= 400)
      $display("TEST FAILED: %s: %s, mode %s, seed %s, cycle %0d, expected %s, seen %s", test_name,
               what, mode_name, seed_name, abs_cycle, expected, seen);
  endfunction

  function automatic void check_eq(string what, longint expected, longint seen);
    check_count++;
    if (seen != expected) fail(what, $sformatf("%0d (0x%0h)", expected, expected),
                               $sformatf("%0d (0x%0h)", seen, seen));
  endfunction

  function automatic void check_true(string what, bit condition, string detail = "");
    check_count++;
    if (!condition) fail(what, "true", detail == "" ? "false" : detail);
  endfunction

  function automatic void trace(string line);
    if (trace_fd != 0) $fdisplay(trace_fd, "%s", line);
  endfunction

  // Device index of a bound monitor from its instance path, -1 outside the devices
  function automatic int device_of(string path);
    for (int k = 0; k + 8 < path.len(); k++)
      if (path.substr(k, k + 6) == "device[") return int'(path.getc(k + 7)) - 48;
    return -1;
  endfunction

  always @(posedge clk) begin
    abs_cycle <= abs_cycle + 1;
    if (abs_cycle > watchdog_limit) begin
      $display("TEST FAILED: watchdog: %s, mode %s, seed %s, cycle %0d", test_name, mode_name,
               seed_name, abs_cycle);
      $fatal(1, "watchdog");
    end
  end

  // ==========================================================================
  // Time bases
  // ==========================================================================
  // sys_cycle is the index of the current cycle in the device's own system
  // time, zero from the second rising edge after rst_n rises. tx_offset maps
  // channel input samples and rx_offset channel output samples to it:
  // sample m on the pulse port is at system cycle m/8 + tx_offset, sample n at
  // the ADC port at n/8 + rx_offset.
  longint sys_cycle   [2] = '{-1, -1};
  int     release_edge[2] = '{0, 0};
  longint tx_offset   [2];
  longint rx_offset   [2];
  bit     offsets_ok  [2] = '{1'b0, 1'b0};

  for (genvar d = 0; d < 2; d++) begin : clock_track
    always @(posedge clk or negedge rst_n[d]) begin
      if (!rst_n[d]) begin
        release_edge[d] <= 0;
        sys_cycle[d]    <= -1;
      end else begin
        if (release_edge[d] < 2) release_edge[d] <= release_edge[d] + 1;
        if (release_edge[d] == 1) sys_cycle[d] <= 0;
        else if (sys_cycle[d] >= 0) sys_cycle[d] <= sys_cycle[d] + 1;
      end
    end
  end

  always @(negedge clk) begin
    for (int d = 0; d < 2; d++) begin
      if (sys_cycle[d] >= 0) begin
        longint tx_map;
        longint rx_map;
        tx_map = sys_cycle[d] - (chan_cycle(d) + 1);
        rx_map = sys_cycle[d] - adc_cycle[d];
        if (offsets_ok[d] && (tx_map != tx_offset[d] || rx_map != rx_offset[d]))
          fail($sformatf("device %0d time map moved", d), $sformatf("%0d %0d", tx_offset[d],
               rx_offset[d]), $sformatf("%0d %0d", tx_map, rx_map));
        tx_offset[d]  = tx_map;
        rx_offset[d]  = rx_map;
        offsets_ok[d] = 1'b1;
      end else offsets_ok[d] = 1'b0;
    end
  end

  function automatic longint chan_cycle(int d);
    return (d == 0) ? air[0].chan.cycle : air[1].chan.cycle;
  endfunction

  // Device time in units; time_shift holds what a deposit added
  longint time_shift [2] = '{0, 0};

  function automatic longint now_units(int d);
    return wrap(sys_cycle[d] * 1024 + time_shift[d]);
  endfunction

  // Device time to the bench's reset-release time base and back
  function automatic longint to_bench(int d, longint units);
    return wrap(units - time_shift[d]);
  endfunction

  function automatic real to_device(int d, real units);
    return real'(wrap(longint'($floor(units)) + time_shift[d])) + (units - $floor(units));
  endfunction

  // Difference of two device times with a fraction, modulo 2^40
  function automatic real time_diff(real a, longint b);
    return real'(signed_diff(longint'($floor(a)), b)) + (a - $floor(a));
  endfunction

  function automatic longint wrap(longint value);
    longint r;
    r = value % TIME_MOD;
    return (r < 0) ? r + TIME_MOD : r;
  endfunction

  function automatic longint signed_diff(longint a, longint b);
    longint r;
    r = wrap(a - b);
    return (r >= TIME_HALF) ? r - TIME_MOD : r;
  endfunction

  // ==========================================================================
  // Channel truth
  // ==========================================================================
  real    path_delay [PATHS];
  real    path_gain  [PATHS];
  real    path_phase [PATHS];
  int     path_count = 1;
  real    offset_ppm = 0.0;
  real    noise_sigma = 2.0;
  real    amplitude = 40.0;

  // Physical delays per device in time units: DAC to antenna, antenna to ADC
  int     hw_tx     [2] = '{0, 0};
  int     hw_rx     [2] = '{0, 0};
  longint frame_ref [2] = '{0, 0};

  // Offset of the sender's crystal against the receiver's
  function automatic real link_ppm(int src);
    return (src == ANCHOR) ? offset_ppm : -offset_ppm;
  endfunction

  function automatic real link_hw(int src);
    return real'(hw_tx[src] + hw_rx[1-src]);
  endfunction

  // Angle of arrival of each link in degrees, drawn within +-60 unless fixed
  real    link_angle  [2] = '{0.0, 0.0};
  bit     angle_fixed [2] = '{1'b0, 1'b0};

  // keep_antennas leaves the antenna phases and delays as they are
  function automatic void apply_channel(int d, bit keep_antennas = 1'b0);
    real phase0;
    real theta;
    for (int p = 0; p < PATHS; p++)
      if (d == 0)
        air[0].chan.set_path(p, path_delay[p], path_gain[p] * $cos(path_phase[p]),
                             path_gain[p] * $sin(path_phase[p]));
      else
        air[1].chan.set_path(p, path_delay[p], path_gain[p] * $cos(path_phase[p]),
                             path_gain[p] * $sin(path_phase[p]));
    phase0 = 0.0;
    if (!keep_antennas) begin
      phase0 = 6.2831853 * real'($urandom_range(999)) / 1000.0;
      if (!angle_fixed[d]) link_angle[d] = real'($urandom_range(120000)) / 1000.0 - 60.0;
    end
    theta = link_angle[d] * 3.14159265358979 / 180.0;
    if (d == 0) begin
      air[0].chan.set_paths(path_count);
      air[0].chan.set_offset(link_ppm(0), frame_ref[0]);
      air[0].chan.set_hw_delay(link_hw(0) / 128.0);
      air[0].chan.set_noise(noise_sigma, 64'(seed_hash() * 2 + 1));
      if (!keep_antennas) air[0].chan.set_arrival(phase0, theta);
    end else begin
      air[1].chan.set_paths(path_count);
      air[1].chan.set_offset(link_ppm(1), frame_ref[1]);
      air[1].chan.set_hw_delay(link_hw(1) / 128.0);
      air[1].chan.set_noise(noise_sigma, 64'(seed_hash() * 2 + 2));
      if (!keep_antennas) air[1].chan.set_arrival(phase0, theta);
    end
  endfunction

  // The drift of a frame is referred to its RMARKER sample, so the true delay
  // at the RMARKER is the path delay whatever the offset. Set before the
  // frame's first sample reaches the channel.
  function automatic void set_frame_reference(int src, longint rmarker);
    frame_ref[src] = to_bench(src, rmarker) / 128 - 8 * tx_offset[src];
    if (src == 0) air[0].chan.set_offset(link_ppm(0), frame_ref[0]);
    else air[1].chan.set_offset(link_ppm(1), frame_ref[1]);
  endfunction

  function automatic longint seed_hash();
    longint h;
    h = 1469598103;
    foreach (seed_name[i]) h = (h * 31 + longint'(seed_name[i])) % 2147483647;
    return h;
  endfunction

  // Offset from +ppm=N, otherwise uniform within +-40 ppm
  function automatic real pick_offset();
    real ppm;
    if ($value$plusargs("ppm=%f", ppm)) return ppm;
    return real'($urandom_range(80000)) / 1000.0 - 40.0;
  endfunction

  // Random line-of-sight or multipath channel, reciprocal in both directions
  function automatic void draw_channel(int paths, real first_db);
    offset_ppm = pick_offset();
    path_count = paths;
    path_delay[0] = 2.0 + real'($urandom_range(30000)) / 1000.0;
    path_gain[0]  = amplitude;
    path_phase[0] = 6.2831853 * real'($urandom_range(999)) / 1000.0;
    for (int p = 1; p < PATHS; p++) begin
      path_delay[p] = path_delay[0] + path_gap + real'($urandom_range(14000)) / 1000.0;
      path_gain[p]  = amplitude * real'($urandom_range(500, 200)) / 1000.0;
      path_phase[p] = 6.2831853 * real'($urandom_range(999)) / 1000.0;
    end
    // the strongest path lies after a weaker first path
    if (paths > 1) begin
      path_gain[0] = amplitude * (10.0 ** (first_db / 20.0));
      path_gain[1] = amplitude;
    end
    apply_channel(ANCHOR);
    apply_channel(TAG);
  endfunction

  function automatic int strongest_path();
    int best;
    best = 0;
    for (int p = 1; p < path_count; p++) if (path_gain[p] > path_gain[best]) best = p;
    return best;
  endfunction

  // ADC-port time of a frame's RMARKER over one path, in the receiver's time
  // units. The frame's drift reference is its RMARKER, so no drift term.
  function automatic real arrival(int src, longint rmarker, int path);
    real m;
    real n;
    m = real'(to_bench(src, rmarker)) / 128.0 - 8.0 * real'(tx_offset[src]);
    n = real'((src == 0) ? air[0].chan.latency : air[1].chan.latency) + m + path_delay[path]
        + link_hw(src) / 128.0;
    return to_device(1 - src, 128.0 * (n + 8.0 * real'(rx_offset[1-src])));
  endfunction

  // The same at the receiving antenna
  function automatic real antenna_arrival(int src, longint rmarker, int path);
    return arrival(src, rmarker, path) - real'(hw_rx[1-src]);
  endfunction

  // ==========================================================================
  // Mode and configuration
  // ==========================================================================
  int          prf        = 0;
  int          code_len   = 0;
  int          sfd_len    = 0;
  int          psr        = 64;
  int          acq_m      = 4;
  int          peak_tap   = 48;
  int          fp_noise   = 'h40;
  int          acq_cfar   = 'h40;
  int          cfo_hold   = 0;
  int          fp_peak    = 'h40;
  real         path_gap   = 2.0;
  real         ts_tolerance = 128.0;
  // With comparable paths the RMARKER may lie on a path other than the strongest
  bit          rmarker_any_path = 1'b0;
  int          cir_shift  = 0;
  int          ant_tx [2] = '{0, 0};
  int          ant_rx [2] = '{0, 0};
  int          chain      = 0;
  logic [31:0] rx_sfd_table;
  logic [31:0] tx_sfd_table;
  logic [255:0] code_words;

  // Carrier in sample rates, 13 (channel 5) unless +carrier=N. Any other
  // carrier programs CFO_CFG.SCALE, and the channel rotates at that carrier.
  real         carrier    = 13.0;

  function automatic int cfo_scale();
    return (carrier == 13.0) ? 0 : int'($floor(250000.0 / carrier + 0.5));
  endfunction

  // NCO word of a carrier offset
  function automatic int nco_word(real ppm);
    return int'($floor(ppm * 1e-6 * carrier * 16777216.0 + 0.5));
  endfunction

  function automatic int spread();
    return prf ? 2 : 4;
  endfunction

  function automatic int lc();
    return code_len ? 127 : 31;
  endfunction

  function automatic int symbol();
    return spread() * lc();
  endfunction

  function automatic int sfd_symbols();
    return sfd_len ? 16 : 8;
  endfunction

  function automatic longint shr_samples();
    return longint'(psr + sfd_symbols()) * symbol();
  endfunction

  function automatic void pick_tables();
    code_words = '0;
    if (code_len) begin
      code_words[31:0]    = EXAMPLE_CODE127_0;
      code_words[63:32]   = EXAMPLE_CODE127_1;
      code_words[95:64]   = EXAMPLE_CODE127_2;
      code_words[127:96]  = EXAMPLE_CODE127_3;
      code_words[159:128] = EXAMPLE_CODE127_4;
      code_words[191:160] = EXAMPLE_CODE127_5;
      code_words[223:192] = EXAMPLE_CODE127_6;
      code_words[255:224] = EXAMPLE_CODE127_7;
    end else begin
      code_words[31:0]  = EXAMPLE_CODE31_0;
      code_words[63:32] = EXAMPLE_CODE31_1;
    end
    rx_sfd_table = sfd_len ? EXAMPLE_SFD16 : EXAMPLE_SFD8;
    tx_sfd_table = rx_sfd_table;
  endfunction

  // Largest despread tap stays below 2^22 with margin for multipath
  function automatic void pick_shift();
    real peak;
    peak = 2.5 * amplitude * real'(lc() - 1) * real'(psr + 2) * 2.0;
    cir_shift = 0;
    while (peak / (2.0 ** cir_shift) > 4194304.0) cir_shift++;
  endfunction

  function automatic string describe_mode();
    return $sformatf("prf %0d lc %0d sfd %0d psr %0d", prf ? 124 : 62, lc(), sfd_symbols(), psr);
  endfunction

  // ==========================================================================
  // Firmware access by device index
  // ==========================================================================
  // Accesses of the bench queue per device for one server process, which is
  // the only caller of the APB host, so each call site stays small.
  typedef struct {
    logic        write;
    logic [15:0] address;
    logic [31:0] data;
  } request_t;

  request_t    requests   [2][$];
  logic [31:0] reply_data [2][int];
  int          issued     [2] = '{0, 0};
  int          served     [2] = '{0, 0};
  int          apb_errors [2] = '{0, 0};
  logic [31:0] events     [2] = '{0, 0};

  for (genvar d = 0; d < 2; d++) begin : server
    initial begin
      request_t    request;
      logic [31:0] data;
      logic        err;
      forever begin
        wait (requests[d].size() > 0);
        request = requests[d].pop_front();
        device[d].fw.host.transfer(request.write, request.address, request.data, 4'hF, data,
                                   err);
        if (err) begin
          apb_errors[d]++;
          fail($sformatf("device %0d pslverr", d), $sformatf("no error at 0x%03h",
               request.address), "error");
        end
        reply_data[d][served[d]] = data;
        served[d]++;
      end
    end
  end

  task automatic access(int d, logic write, logic [15:0] address, logic [31:0] data,
                        output logic [31:0] rdata);
    request_t request;
    int       ticket;
    ticket = issued[d]++;
    request.write   = write;
    request.address = address;
    request.data    = data;
    requests[d].push_back(request);
    wait (served[d] > ticket);
    rdata = reply_data[d][ticket];
    reply_data[d].delete(ticket);
  endtask

  task automatic wr(int d, logic [15:0] address, logic [31:0] data);
    logic [31:0] unused;
    access(d, 1'b1, address, data, unused);
  endtask

  task automatic rd(int d, logic [15:0] address, output logic [31:0] data);
    access(d, 1'b0, address, 32'h0, data);
  endtask

  task automatic rd_time(int d, logic [15:0] address, output logic [39:0] value);
    logic [31:0] low;
    logic [31:0] high;
    rd(d, address, low);
    rd(d, address + 16'd4, high);
    value = {high[7:0], low};
  endtask

  // Pending events are collected into events[d] and cleared at the block
  task automatic poll_events(int d);
    logic [31:0] pending;
    rd(d, NVU_REG_IRQ_PEND, pending);
    if (pending != 0) begin
      wr(d, NVU_REG_IRQ_PEND, pending);
      events[d] |= pending;
    end
  endtask

  task automatic clear_events(int d);
    poll_events(d);
    events[d] = '0;
  endtask

  task automatic wait_events(int d, logic [31:0] mask, int limit, output bit seen);
    longint deadline;
    deadline = longint'(abs_cycle) + limit;
    seen = 1'b0;
    forever begin
      if ((events[d] & mask) != 0) begin
        seen = 1'b1;
        return;
      end
      if (longint'(abs_cycle) >= deadline) return;
      if (irq[d] === 1'b1) poll_events(d);
      else @(posedge clk);
    end
  endtask

  function automatic logic [31:0] events_of(int d);
    return events[d];
  endfunction

  function automatic void set_idle(int d, int idle, int waits);
    if (d == 0) begin
      device[0].fw.host.idle_max = idle;
      device[0].fw.host.wait_max = waits;
    end else begin
      device[1].fw.host.idle_max = idle;
      device[1].fw.host.wait_max = waits;
    end
  endfunction

  // Configure one device and commit
  task automatic configure(int d, int rearm = 0, int pto = 0, int sfdto = 0, int fto = 0,
                           int nco = 0);
    logic [15:0] address [$];
    logic [31:0] value   [$];
    for (int w = 0; w < NVU_CODE_WORDS; w++) begin
      address.push_back(NVU_REG_CODE0 + 16'(4 * w));
      value.push_back(code_words[32*w+:32]);
    end
    address = {address, NVU_REG_SFD_TABLE, NVU_REG_MODE, NVU_REG_PSR, NVU_REG_ANT_DLY,
               NVU_REG_PTO, NVU_REG_SFDTO, NVU_REG_FTO, NVU_REG_NCO_INIT, NVU_REG_AGC_CFG,
               NVU_REG_ACQ_CFG, NVU_REG_CIR_CFG, NVU_REG_FP_CFG, NVU_REG_CFO_CFG, NVU_REG_IRQ_EN,
               NVU_REG_CTRL};
    value.push_back((d == ANCHOR) ? tx_sfd_table : rx_sfd_table);
    value.push_back(32'((prf << NVU_MODE_PRF) | (code_len << NVU_MODE_CODE_LEN)
                        | (sfd_len << NVU_MODE_SFD_LEN) | (rearm << NVU_MODE_REARM)
                        | (chain << NVU_MODE_CHAIN)));
    value.push_back(32'(psr));
    value.push_back((32'(ant_rx[d]) << NVU_ANT_RX_LSB) | 32'(ant_tx[d]));
    value.push_back(32'(pto));
    value.push_back(32'(sfdto));
    value.push_back(32'(fto));
    value.push_back(32'(nco) & 32'h00FF_FFFF);
    value.push_back(32'h1857_1000);
    value.push_back(32'(acq_m) | (32'(acq_cfar) << NVU_ACQ_CFAR_LSB));
    value.push_back(32'(peak_tap) | (32'(cir_shift) << NVU_CIR_SHIFT_LSB));
    value.push_back(32'(fp_noise) | (32'(fp_peak) << 8));
    value.push_back((32'(cfo_hold) << 24) | 32'(cfo_scale()));
    value.push_back(32'h3FFFF);
    value.push_back(32'(1 << NVU_CTRL_COMMIT));
    if (address.size() != value.size()) $fatal(1, "configure: %0d addresses, %0d values",
                                               address.size(), value.size());
    foreach (address[i]) wr(d, address[i], value[i]);
    clear_events(d);
  endtask

  // The SFD table is idle-only, so a mismatching TX table goes in directly
  task automatic set_tx_table(logic [31:0] table_words);
    tx_sfd_table = table_words;
    wr(ANCHOR, NVU_REG_SFD_TABLE, table_words);
  endtask

  // ==========================================================================
  // Time base check by register read
  // ==========================================================================
  // A read returns the time of its setup phase, which the port shows
  longint last_lo_setup [2];

  always @(negedge clk)
    for (int d = 0; d < 2; d++)
      if (psel[d] === 1'b1 && penable[d] === 1'b0 && paddr[d] == NVU_REG_SYS_TIME_LO)
        last_lo_setup[d] = sys_cycle[d];

  task automatic check_time_base(int d);
    logic [31:0] low;
    logic [31:0] high;
    longint      expected;
    rd(d, NVU_REG_SYS_TIME_LO, low);
    expected = now_from_setup(d);
    rd(d, NVU_REG_SYS_TIME_HI, high);
    check_eq($sformatf("device %0d SYS_TIME read against the reset-release time base", d),
             expected, longint'({high[7:0], low}));
  endtask

  function automatic longint now_from_setup(int d);
    return wrap(last_lo_setup[d] * 1024 + time_shift[d]);
  endfunction

  // ==========================================================================
  // Port monitors
  // ==========================================================================
  // Transmit frames: first and last nonzero pulse, enable edges, pulse count
  longint tx_first_pulse [2];
  longint tx_last_pulse  [2];
  longint tx_pulses      [2];
  longint tx_en_rise     [2];
  longint tx_en_fall     [2];
  longint rx_en_rise     [2];
  longint rx_en_fall     [2];
  logic   prev_tx_en     [2] = '{1'b0, 1'b0};
  logic   prev_rx_en     [2] = '{1'b0, 1'b0};
  logic   prev_irq       [2] = '{1'b0, 1'b0};
  longint irq_rise       [2][$];
  bit     dump_adc       [2] = '{1'b0, 1'b0};
  bit     adc_lines      [2] = '{1'b1, 1'b1};
  bit     pulse_dump     [2] = '{1'b0, 1'b0};
  bit     sfd_stream     [2] = '{1'b0, 1'b0};

  // Sequencer verdicts, written by nvu_tb_seq_trace
  longint      seq_detect_at  [2] = '{-1, -1};
  longint      seq_cancel_at  [2] = '{-1, -1};
  longint      seq_end_at     [2] = '{-1, -1};
  longint      seq_start_at   [2][$];
  longint      sts_done_at    [2] = '{-1, -1};
  logic [31:0] seq_end_evt    [2];
  logic [31:0] seq_end_phase  [2];
  bit          seq_end_failed [2];

  always @(negedge clk) begin
    for (int d = 0; d < 2; d++) begin
      if (sys_cycle[d] >= 0) begin
        if (afe_tx_en[d] === 1'b1 && prev_tx_en[d] !== 1'b1) begin
          tx_en_rise[d]     = sys_cycle[d];
          tx_first_pulse[d] = -1;
          tx_pulses[d]      = 0;
        end
        if (afe_tx_en[d] !== 1'b1 && prev_tx_en[d] === 1'b1) tx_en_fall[d] = sys_cycle[d] - 1;
        if (afe_rx_en[d] === 1'b1 && prev_rx_en[d] !== 1'b1) rx_en_rise[d] = sys_cycle[d];
        if (afe_rx_en[d] !== 1'b1 && prev_rx_en[d] === 1'b1) rx_en_fall[d] = sys_cycle[d] - 1;
        if (irq[d] === 1'b1 && prev_irq[d] !== 1'b1) irq_rise[d].push_back(sys_cycle[d]);
        for (int k = 0; k < NVU_LANES; k++) begin
          if (tx_pulse[d][2*k+:2] != 2'b00) begin
            longint sample;
            sample = sys_cycle[d] * 8 + k;
            if (tx_first_pulse[d] < 0) tx_first_pulse[d] = sample;
            tx_last_pulse[d] = sample;
            tx_pulses[d]++;
            if (afe_tx_en[d] !== 1'b1) fail($sformatf("device %0d pulse without afe_tx_en", d),
                                            "afe_tx_en 1", "0");
          end
        end
        // dump_adc also enables the trace monitors, adc_lines only the samples
        if (dump_adc[d] && adc_lines[d]) begin
          string              line;
          logic [127:0]       word_i;
          logic [127:0]       word_q;
          logic signed [7:0]  code_i;
          logic signed [7:0]  code_q;
          line = $sformatf("A %0d %0d %0d", d, sys_cycle[d], afe_rx_en[d]);
          word_i = adc_i[d];
          word_q = adc_q[d];
          for (int lane = 0; lane < NVU_CHAINS * NVU_LANES; lane++) begin
            code_i = word_i[8*lane+:8];
            code_q = word_q[8*lane+:8];
            line = {line, $sformatf(" %0d %0d", int'(code_i), int'(code_q))};
          end
          trace(line);
        end
      end else begin
        if (rst_n[d] === 1'b0) begin
          if (pready[d] !== 1'b0 || irq[d] !== 1'b0 || afe_rx_en[d] !== 1'b0 ||
              afe_tx_en[d] !== 1'b0 || tx_pulse[d] !== 16'h0 || afe_gain[d] !== {5'd16, 5'd16})
            fail($sformatf("device %0d ports in reset", d),
                 "pready 0, irq 0, enables 0, pulses 0, gain 16/16",
                 $sformatf("pready %b irq %b rx %b tx %b pulse %h gain %h", pready[d], irq[d],
                           afe_rx_en[d], afe_tx_en[d], tx_pulse[d], afe_gain[d]));
        end
      end
      prev_tx_en[d] = afe_tx_en[d];
      prev_rx_en[d] = afe_rx_en[d];
      prev_irq[d]   = irq[d];
    end
  end

  // ==========================================================================
  // Transmit and receive steps
  // ==========================================================================
  // Delayed TX from the anchor whose first preamble sample leaves lead cycles
  // from now plus a random lane. Returns the scheduled RMARKER time.
  task automatic send_frame(int d, int lead, output longint rmarker);
    logic [31:0] low;
    logic [31:0] high;
    longint      now;
    longint      first;
    rd(d, NVU_REG_SYS_TIME_LO, low);
    rd(d, NVU_REG_SYS_TIME_HI, high);
    now   = longint'({high[7:0], low});
    first = now + 1024 * longint'(lead) + 128 * longint'($urandom_range(7));
    rmarker = wrap(first + 128 * shr_samples());
    set_frame_reference(d, rmarker);
    wr(d, NVU_REG_DX_TIME_LO, rmarker[31:0]);
    wr(d, NVU_REG_DX_TIME_HI, {24'd0, rmarker[39:32]});
    wr(d, NVU_REG_CTRL, 32'((1 << NVU_CTRL_COMMIT) | (1 << NVU_CTRL_TX_START)
                            | (1 << NVU_CTRL_DELAYED)));
  endtask

  task automatic start_rx(int d);
    wr(d, NVU_REG_CTRL, 32'((1 << NVU_CTRL_COMMIT) | (1 << NVU_CTRL_RX_START)));
  endtask

  // Lead that leaves the receiver two acquisition rounds of noise
  function automatic int frame_lead();
    return 48 + 2 * acq_m * symbol() / 8;
  endfunction

  function automatic int frame_cycles();
    return int'(shr_samples() / 8);
  endfunction

  // TX-side checks of one sent frame against its schedule
  task automatic check_tx(int d, longint rmarker);
    bit          seen;
    logic [39:0] tx_ts;
    logic [31:0] frame;
    longint      first;
    int          first_code;
    int          last_sfd;
    longint      expected_pulses;
    int          nonzero;

    wait_events(d, (1 << NVU_EVT_TX_DONE) | (1 << NVU_EVT_LATE), frame_cycles() + 4000, seen);
    check_true($sformatf("device %0d TX_DONE", d), seen && events_of(d)[NVU_EVT_TX_DONE],
               $sformatf("events 0x%0h", events_of(d)));
    events[d] &= ~((32'h1 << NVU_EVT_TX_DONE) | (32'h1 << NVU_EVT_LATE));
    if (!seen) return;
    rd(d, NVU_REG_RES_FRAME, frame);
    rd_time(d, NVU_REG_TX_TS_LO, tx_ts);
    check_eq($sformatf("device %0d TX_TS = DX_TIME + TX antenna delay", d),
             wrap(rmarker + ant_tx[d]), longint'(tx_ts));
    check_true($sformatf("device %0d RES_FRAME of a TX", d),
               frame[NVU_RES_IS_TX] && frame[NVU_RES_TS_VALID] && !frame[NVU_RES_FAILED],
               $sformatf("0x%08h", frame));

    // pulse port against the air format
    first = to_bench(d, rmarker) / 128 - shr_samples();
    first_code = 0;
    while (code_words[2*first_code+:2] == 2'b00 || code_words[2*first_code+:2] == 2'b10)
      first_code++;
    nonzero = 0;
    for (int i = 0; i < lc(); i++) if (code_words[2*i] == 1'b1) nonzero++;
    expected_pulses = longint'(psr) * nonzero;
    last_sfd = -1;
    for (int j = 0; j < sfd_symbols(); j++)
      if (tx_sfd_table[2*j] == 1'b1) begin
        expected_pulses += nonzero;
        last_sfd = j;
      end
    check_eq($sformatf("device %0d afe_tx_en rise at the first preamble cycle", d), first / 8,
             tx_en_rise[d]);
    check_eq($sformatf("device %0d first pulse sample", d), first + first_code * spread(),
             tx_first_pulse[d]);
    check_eq($sformatf("device %0d pulse count", d), expected_pulses, tx_pulses[d]);
    check_true($sformatf("device %0d last pulse before the RMARKER", d),
               tx_last_pulse[d] < first + shr_samples()
               && tx_last_pulse[d] >= first + shr_samples() - symbol(),
               $sformatf("last %0d rmarker sample %0d", tx_last_pulse[d], first + shr_samples()));
  endtask

  // ==========================================================================
  // Receive results
  // ==========================================================================
  typedef struct {
    bit          done;
    logic [31:0] events;
    logic [31:0] frame;
    logic [39:0] rx_ts;
    logic [39:0] rmarker;
    logic [31:0] fp_index;
    logic [31:0] fp_amp;
    logic [31:0] peak_amp;
    logic [31:0] noise;
    logic [31:0] acc_count;
    logic [31:0] pdoa;
    logic [31:0] cfo_ppm;
    logic [31:0] cfo_nco;
    logic [31:0] slips;
  } rx_result_t;

  task automatic collect_rx(int d, int limit, output rx_result_t r);
    bit          seen;
    logic [15:0] address [9];
    logic [31:0] value   [9];
    wait_events(d, (1 << NVU_EVT_RX_DONE) | (1 << NVU_EVT_PTO) | (1 << NVU_EVT_SFDTO)
                | (1 << NVU_EVT_FTO) | (1 << NVU_EVT_SFD_FAIL), limit, seen);
    r.done   = seen && events_of(d)[NVU_EVT_RX_DONE];
    r.events = events_of(d);
    address = '{NVU_REG_RES_FRAME, NVU_REG_RX_TS_LO, NVU_REG_RX_TS_HI, NVU_REG_RMARKER_LO,
                NVU_REG_RMARKER_HI, NVU_REG_FP_INDEX, NVU_REG_FP_AMP, NVU_REG_PEAK_AMP,
                NVU_REG_NOISE};
    foreach (address[i]) rd(d, address[i], value[i]);
    rd(d, NVU_REG_ACC_COUNT, r.acc_count);
    rd(d, NVU_REG_PDOA, r.pdoa);
    rd(d, NVU_REG_CFO_PPM, r.cfo_ppm);
    rd(d, NVU_REG_CFO_NCO, r.cfo_nco);
    rd(d, NVU_REG_SLIPS, r.slips);
    r.frame    = value[0];
    r.rx_ts    = {value[2][7:0], value[1]};
    r.rmarker  = {value[4][7:0], value[3]};
    r.fp_index = value[5];
    r.fp_amp   = value[6];
    r.peak_amp = value[7];
    r.noise    = value[8];
  endtask

  // Samples from the RMARKER to the frame end, for the slip bound. Slips go on
  // through the STS and the data, so a test that sends them sets it.
  longint rx_tail = 0;

  // One received frame against the channel truth. tx_rmarker is the TX
  // device's scheduled RMARKER, src that device.
  task automatic check_rx(int d, int src, longint tx_rmarker, rx_result_t r, string label);
    real    first_arrival;
    real    strong_arrival;
    real    expected_ts;
    real    error;
    longint exact;
    longint residual;
    int     strongest;
    real    rmarker_error;
    real    rmarker_slack;
    real    rmarker_low;
    real    rmarker_high;

    trace($sformatf("#frame %s sfd %08h", label, rx_sfd_table));
    check_true({label, ": RX_DONE"}, r.done, $sformatf("events 0x%0h", r.events));
    check_true({label, ": RES_FRAME of a good RX"},
               !r.frame[NVU_RES_IS_TX] && r.frame[NVU_RES_TS_VALID] && r.frame[NVU_RES_FP_VALID]
               && !r.frame[NVU_RES_FAILED], $sformatf("0x%08h", r.frame));
    if (!r.done) begin
      trace($sformatf("#rx %s device %0d src %0d done 0 events %0d", label, d, src, r.events));
      return;
    end

    // sequencer formula; the residual difference lies within two samples
    exact = wrap(longint'(r.rmarker) + longint'(r.fp_index[15:0]) - 128 * peak_tap - ant_rx[d]);
    residual = signed_diff(longint'(r.rx_ts), exact);
    check_true({label, ": RX_TS = RMARKER + FP_INDEX - 128 PEAK_TAP + residuals - RX antenna delay"},
               residual > -256 && residual < 256,
               $sformatf("RX_TS %0d, formula without residuals %0d", r.rx_ts, exact));

    // float truth: first path and the strongest path at the ADC port
    first_arrival  = arrival(src, tx_rmarker, 0);
    strongest      = strongest_path();
    strong_arrival = arrival(src, tx_rmarker, strongest);
    expected_ts    = first_arrival - real'(ant_rx[d]);
    error = real'(signed_diff(longint'(r.rx_ts), longint'($floor(expected_ts))))
            - (expected_ts - $floor(expected_ts));
    check_count++;
    if (error < -ts_tolerance || error > ts_tolerance)
      fail({label, ": RX_TS against the true first path at the antenna"},
           $sformatf("%.1f within %.0f units", expected_ts, ts_tolerance),
           $sformatf("%0d, error %.1f units", r.rx_ts, error));

    // offset figures of the frame: a gross bound here, precision in the target run
    begin
      real ppm_seen;
      real word_error;
      real bound;
      bound      = ppm_bound();
      ppm_seen   = real'($signed(r.cfo_ppm)) / 65536.0;
      word_error = real'($signed(r.cfo_nco[23:0]) - nco_word(link_ppm(src)));
      check_true({label, $sformatf(": CFO_PPM within %.0f ppm of the sender's offset", bound)},
                 ppm_seen - link_ppm(src) <= bound && link_ppm(src) - ppm_seen <= bound,
                 $sformatf("%.4f ppm, true %.4f ppm", ppm_seen, link_ppm(src)));
      check_true({label, $sformatf(": CFO_NCO within %.0f ppm of the true word", bound)},
                 word_error * word_error <= bound * bound * real'(nco_word(1.0))
                 * real'(nco_word(1.0)),
                 $sformatf("word %0d, true %0d", $signed(r.cfo_nco[23:0]),
                           nco_word(link_ppm(src))));
    end

    // whole slips: at least the drift over the accumulation, at most the
    // drift over the whole frame
    begin
      real rate;
      real accumulated;
      real frame_drift;
      int  slips;
      rate = (link_ppm(src) < 0.0) ? -link_ppm(src) * 1e-6 : link_ppm(src) * 1e-6;
      accumulated = rate * real'(r.acc_count[12:0]) * real'(symbol());
      frame_drift = rate * real'(shr_samples() + rx_tail);
      slips = $signed(r.slips[15:0]);
      if (slips < 0) slips = -slips;
      // a fast transmitter moves the signal earlier, so its slips are SKIPs
      check_true({label, ": SLIPS follow the drift"},
                 real'(slips) >= $floor(accumulated) && real'(slips) <= $ceil(frame_drift) + 1.0
                 && !(link_ppm(src) > 0.0 && $signed(r.slips[15:0]) > 0)
                 && !(link_ppm(src) < 0.0 && $signed(r.slips[15:0]) < 0),
                 $sformatf("%0d slips, drift %.2f samples accumulated, %.2f over the frame",
                           $signed(r.slips[15:0]), accumulated, frame_drift));
    end

    // RMARKER against the strongest path, within the coarse slot and the residual
    rmarker_error = -time_diff(strong_arrival, longint'(r.rmarker));
    rmarker_slack = rmarker_residual(link_ppm(src));
    rmarker_low   = -128.0 * (real'(spread()) + PULSE_SPREAD + rmarker_slack);
    rmarker_high  = 128.0 * (PULSE_SPREAD + rmarker_slack);
    if (!rmarker_any_path)
      check_true({label, ": RMARKER within the coarse slot and the residual of the strongest path"},
                 rmarker_error >= rmarker_low && rmarker_error <= rmarker_high,
                 $sformatf("RMARKER %0d, strongest path arrival %.1f, difference %.1f units, bound %.1f to %.1f",
                           r.rmarker, strong_arrival, rmarker_error, rmarker_low, rmarker_high));
    else begin
      int held_by;
      held_by = -1;
      for (int p = 0; p < path_count; p++) begin
        real path_error;
        path_error = -time_diff(arrival(src, tx_rmarker, p), longint'(r.rmarker));
        if (path_error >= rmarker_low && path_error <= rmarker_high
            && (held_by < 0 || p == strongest))
          held_by = p;
      end
      check_true({label, ": RMARKER within the coarse slot and the residual of a path"},
                 held_by >= 0,
                 $sformatf("RMARKER %0d, strongest path arrival %.1f, difference %.1f units, bound %.1f to %.1f about each of %0d paths",
                           r.rmarker, strong_arrival, rmarker_error, rmarker_low, rmarker_high,
                           path_count));
      if (held_by >= 0 && held_by != strongest)
        $display("%s: RMARKER on path %0d, %.2f samples from the strongest", label, held_by,
                 path_delay[held_by] - path_delay[strongest]);
    end

    trace($sformatf("#rx %s device %0d src %0d done 1 tx_rmarker %0d rx_ts %0d rmarker %0d fp_index %0d fp_amp %0d peak_amp %0d noise %0d acc %0d skipped %0d first %.3f strongest %.3f error %.2f delay0 %.9g delay_strong %.9g ant_rx %0d peak_tap %0d tx_offset %0d rx_offset %0d hw %.1f ppm %.6f pdoa %0d cfo_ppm %0d cfo_nco %0d slips %0d residual %0d tx_shift %0d rx_shift %0d",
                    label, d, src, tx_rmarker, r.rx_ts, r.rmarker, r.fp_index[15:0], r.fp_amp,
                    r.peak_amp, r.noise, r.acc_count[12:0], r.acc_count[28:16], first_arrival,
                    strong_arrival, error,
                    path_delay[0], path_delay[strongest], ant_rx[d], peak_tap, tx_offset[src],
                    rx_offset[d], link_hw(src), link_ppm(src), $signed(r.pdoa[15:0]),
                    $signed(r.cfo_ppm), $signed(r.cfo_nco[23:0]), $signed(r.slips[15:0]),
                    residual, time_shift[src], time_shift[d]));
    $display("%s: RX_TS error %.1f units against the true first path", label, error);
  endtask

  // ==========================================================================
  // RMARKER bound
  // ==========================================================================
  // The coarse slot starts up to L samples and the main lobe of the pulse
  // before the strongest path, or up to the main lobe after it. The residual
  // at the RMARKER moves the path by up to the value below, in samples.
  localparam real PULSE_SPREAD      = 1.0;
  localparam real SLIP_MARGIN       = 1.0 / 16.0;
  localparam int  REFERENCE_CYCLES  = 75 + 22 + 80 + 24 + 96;

  function automatic int coarse_symbols();
    if (psr < 64) return 4;
    case (symbol())
      62:      return 12;
      124:     return 6;
      default: return 4;
    endcase
  endfunction

  function automatic real rmarker_residual(real ppm);
    real rate;
    real reference;
    real frame;
    real sawtooth;
    rate      = ((ppm < 0.0) ? -ppm : ppm) * 1e-6;
    reference = real'((acq_m + coarse_symbols() + 3) * symbol() + 8 * REFERENCE_CYCLES);
    frame     = real'((psr + sfd_symbols() + acq_m) * symbol());
    sawtooth  = 2.0 * rate * reference + 1.0 + 16.0 * rate + SLIP_MARGIN;
    return SLIP_MARGIN + ((rate * frame < sawtooth) ? rate * frame : sawtooth);
  endfunction

  // Offset error allowed in one frame: 1 ppm, or the larger figure that the
  // offset tracker specification expects for short symbols with few of them
  function automatic real ppm_bound();
    return (symbol() == 62 && psr < 64) ? 3.0 : 1.0;
  endfunction

  // The published CIR of one chain, N taps of I and Q
  logic signed [23:0] cir_i [2][512];
  logic signed [23:0] cir_q [2][512];

  task automatic read_cir(int d, int chain_index, int taps, int slot, int first = 0);
    logic [31:0] value;
    logic [15:0] base;
    base = chain_index ? NVU_WIN_CIR1 : NVU_WIN_CIR0;
    set_idle(d, 0, 8);
    for (int k = first; k < first + taps; k++) begin
      rd(d, base + 16'(8 * k), value);
      cir_i[slot][k] = value[23:0];
      check_true("CIR window sign extension", value[31:24] == {8{value[23]}},
                 $sformatf("0x%08h", value));
      rd(d, base + 16'(8 * k + 4), value);
      cir_q[slot][k] = value[23:0];
    end
    set_idle(d, 3, 8);
  endtask

  function automatic void dump_cir(int slot, int chain_index, int taps, string label,
                                   int first = 0);
    for (int k = first; k < first + taps; k++)
      trace($sformatf("C %s %0d %0d %0d %0d", label, chain_index, k, cir_i[slot][k],
                      cir_q[slot][k]));
  endfunction

  // Both chains into slots 0 and 1 and the trace. The header names the taps
  // that the post-check must find for each chain.
  task automatic trace_cirs(int d, string label, int taps, int first = 0);
    trace($sformatf("#cirs %s first %0d taps %0d", label, first, taps));
    for (int c = 0; c < NVU_CHAINS; c++) begin
      read_cir(d, c, taps, c, first);
      dump_cir(c, c, taps, label, first);
    end
  endtask

  // First tap of the noise floor ahead of the first-path window
  function automatic int noise_first_tap();
    int window_first;
    int count;
    window_first = peak_tap - 24;
    count = 1;
    while (2 * count <= window_first && 2 * count <= 128) count *= 2;
    return (window_first > 0) ? window_first - count : 0;
  endfunction

  // CIR peak against the strongest path, placed at PEAK_TAP by the coarse timing
  function automatic void check_cir_peak(int slot, int taps, rx_result_t r, real strong_arrival,
                                         string label, int first = 0);
    longint best;
    int     best_tap;
    real    expected_tap;
    real    distance;
    best = -1;
    best_tap = 0;
    for (int k = first; k < first + taps; k++) begin
      longint a;
      longint b;
      longint m;
      a = (cir_i[slot][k] < 0) ? -longint'(cir_i[slot][k]) : longint'(cir_i[slot][k]);
      b = (cir_q[slot][k] < 0) ? -longint'(cir_q[slot][k]) : longint'(cir_q[slot][k]);
      m = (a > b) ? a + b / 2 : b + a / 2;
      if (m > best) begin
        best = m;
        best_tap = k;
      end
    end
    expected_tap = real'(peak_tap) + time_diff(strong_arrival, longint'(r.rmarker)) / 128.0;
    distance = real'(best_tap) - expected_tap;
    check_true({label, ": CIR peak tap at the strongest path"}, distance >= -1.0 && distance <= 1.0,
               $sformatf("peak tap %0d, expected %.2f", best_tap, expected_tap));
    check_eq({label, ": PEAK_AMP is the largest CIR magnitude"}, best, longint'(r.peak_amp));
  endfunction

  // ==========================================================================
  // Time counter deposit
  // ==========================================================================
  // The tests request the deposit from this process, because Verilator
  // refuses a blocking write from a class method to a register that the
  // design assigns with a nonblocking one. It completes in the time step of
  // the request.
  int     deposit_device = -1;
  longint deposit_cycles;

  initial
    forever begin
      wait (deposit_device >= 0);
`ifdef NVU_TB_TIME_PATH
      if (deposit_device == 0) device[0].dut.`NVU_TB_TIME_PATH = 30'(deposit_cycles);
      else device[1].dut.`NVU_TB_TIME_PATH = 30'(deposit_cycles);
`endif
      deposit_device = -1;
    end

  // ==========================================================================
  // Tests
  // ==========================================================================
  // The test library is a class because Verilator keeps class methods out of
  // line. A task of the module would be inlined at every call site into the
  // main initial block, whose size sets the memory of the build.
  class e2e_tests;
    `include "nvu_tb_e2e_tests.sv"
    `include "nvu_tb_e2e_data.sv"
    `include "nvu_tb_e2e_accuracy.sv"
    `include "nvu_tb_e2e_sfd.sv"
    `include "nvu_tb_e2e_stages.sv"
    `include "nvu_tb_e2e_guard.sv"
    `include "nvu_tb_e2e_expiry.sv"
    `include "nvu_tb_e2e_ranges.sv"
    `include "nvu_tb_e2e_levels.sv"
    `include "nvu_tb_e2e_paths.sv"
    `include "nvu_tb_e2e_marker.sv"
    `include "nvu_tb_e2e_gears.sv"
  endclass

  e2e_tests tests = new;

  // ==========================================================================
  // Pulse dump for the air-format post-check
  // ==========================================================================
  always @(negedge clk)
    for (int d = 0; d < 2; d++)
      if (pulse_dump[d] && sys_cycle[d] >= 0)
        for (int k = 0; k < NVU_LANES; k++)
          if (tx_pulse[d][2*k+:2] != 2'b00)
            trace($sformatf("P %0d %0d %0d", d, sys_cycle[d] * 8 + k,
                            (tx_pulse[d][2*k+:2] == 2'b01) ? 1 : -1));

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    string cases;
    if (!$value$plusargs("test=%s", test_name)) test_name = "frame";
    if (!$value$plusargs("seedname=%s", seed_name)) seed_name = "default";
    if (!$value$plusargs("outdir=%s", out_dir)) out_dir = ".";
    void'($value$plusargs("watchdog=%d", watchdog_limit));
    void'($value$plusargs("prf=%d", prf));
    void'($value$plusargs("code=%d", code_len));
    void'($value$plusargs("sfd16=%d", sfd_len));
    void'($value$plusargs("psr=%d", psr));
    void'($value$plusargs("chain=%d", chain));
    void'($value$plusargs("peak=%d", peak_tap));
    void'($value$plusargs("fpnoise=%d", fp_noise));
    void'($value$plusargs("fppeak=%d", fp_peak));
    void'($value$plusargs("hold=%d", cfo_hold));
    void'($value$plusargs("gap=%f", path_gap));
    void'($value$plusargs("tol=%f", ts_tolerance));
    void'($value$plusargs("carrier=%f", carrier));
    air[0].chan.carrier_ratio = carrier;
    air[1].chan.carrier_ratio = carrier;
    trace_fd = $fopen({out_dir, "/e2e_trace.txt"}, "w");
    if (trace_fd == 0) begin
      $display("TEST FAILED: cannot open %s/e2e_trace.txt", out_dir);
      $fatal(1, "trace");
    end
    if (!$value$plusargs("acqm=%d", acq_m) && psr >= 1024) acq_m = 8;
    pick_tables();
    mode_name = describe_mode();
    trace($sformatf("#test %s seed %s prf %0d code %0d sfd16 %0d psr %0d peak %0d chain %0d carrier %.3f",
                    test_name, seed_name, prf, code_len, sfd_len, psr, peak_tap, chain, carrier));
    trace($sformatf("#code %064h", code_words));

    // devices leave reset at different times, so their clocks differ
    repeat (3) @(posedge clk);
    rst_n[ANCHOR] <= 1'b1;
    repeat ($urandom_range(40, 5)) @(posedge clk);
    rst_n[TAG] <= 1'b1;
    repeat (4) @(posedge clk);

    if (test_name.substr(0, 6) == "levels_") tests.run_levels_test(test_name);
    else tests.run_ranges_test(test_name);

    for (int d = 0; d < 2; d++) begin
      int errors;
      errors = apb_errors[d] + ((d == 0) ? device[0].fw.apb_errors : device[1].fw.apb_errors);
      check_eq($sformatf("device %0d APB errors", d), 0, errors);
    end
    trace("#end");
    $fclose(trace_fd);
    trace_fd = 0;
    if (check_count == 0) fail("no checks ran", ">0", "0");
    if (error_count != 0) begin
      $display("TEST FAILED: %s, %0d of %0d checks failed, mode %s, seed %s", test_name,
               error_count, check_count, mode_name, seed_name);
      $fatal(1, "failed");
    end
    $display("%s: %0d checks", test_name, check_count);
    $display("TEST PASSED");
    $finish;
  end

endmodule
