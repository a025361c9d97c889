// ============================================================================
// nvu_tb_rx.sv : top-level receive bench through channel and ADC
// ============================================================================

`timescale 1ns / 1ps

module nvu_tb_rx;

  `include "nvu_params.vh"
  `include "nvu_regs.vh"

  localparam real    CLK_NS       = 16.0256;
  localparam integer WATCHDOG_CYC = 400000;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  logic                                   clk = 1'b0;
  logic                                   rst_n = 1'b1;
  logic [NVU_APB_AW-1:0]                  paddr;
  logic                                   psel;
  logic                                   penable;
  logic                                   pwrite;
  logic [NVU_APB_DW-1:0]                  pwdata;
  logic [3:0]                             pstrb;
  logic [2:0]                             pprot;
  logic [NVU_APB_DW-1:0]                  prdata;
  logic                                   pready;
  logic                                   pslverr;
  logic                                   irq;
  logic [NVU_CHAINS*NVU_LANES*NVU_ADC_W-1:0] adc_i;
  logic [NVU_CHAINS*NVU_LANES*NVU_ADC_W-1:0] adc_q;
  logic [NVU_CHAINS*NVU_GAIN_W-1:0]       afe_gain;
  logic                                   afe_rx_en;
  logic                                   afe_tx_en;
  logic [NVU_LANES*NVU_PULSE_W-1:0]       tx_pulse;

  real                                    ana_i [NVU_CHAINS][NVU_LANES];
  real                                    ana_q [NVU_CHAINS][NVU_LANES];
  longint                                 ana_cycle;
  longint                                 adc_cycle;

  always #(CLK_NS / 2.0) clk = ~clk;

  // Run three edges before the reset, with assertions off, so that the
  // internal reset synchronizer holds ones and every flop behind it sees a
  // falling reset edge. A synchronizer whose random start value is already
  // low gives its flops no edge, and they keep random values into the first
  // check.
  initial begin
    $assertoff;
    repeat (3) @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    $asserton;
  end

  nvu_top dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .paddr    (paddr),
      .psel     (psel),
      .penable  (penable),
      .pwrite   (pwrite),
      .pwdata   (pwdata),
      .pstrb    (pstrb),
      .pprot    (pprot),
      .prdata   (prdata),
      .pready   (pready),
      .pslverr  (pslverr),
      .irq      (irq),
      .adc_i    (adc_i),
      .adc_q    (adc_q),
      .afe_gain (afe_gain),
      .afe_rx_en(afe_rx_en),
      .afe_tx_en(afe_tx_en),
      .tx_pulse (tx_pulse)
  );

  nvu_apb_host host (
      .clk    (clk),
      .paddr  (paddr),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  nvu_channel_model chan (
      .clk      (clk),
      .enable   (1'b1),
      .tx_pulse ('0),
      .ana_i    (ana_i),
      .ana_q    (ana_q),
      .ana_cycle(ana_cycle)
  );

  // The front-end constants repeat a name of the register map, so the ADC
  // and its constants get a scope of their own.
  if (1) begin : afe
    `include "nvu_rfe_defs.vh"

    nvu_adc_model #(
        .GAIN_LAT(NVU_AFE_GAIN_LAT)
    ) adc (
        .clk      (clk),
        .ana_i    (ana_i),
        .ana_q    (ana_q),
        .ana_cycle(ana_cycle),
        .afe_gain (afe_gain),
        .adc_i    (adc_i),
        .adc_q    (adc_q),
        .adc_cycle(adc_cycle)
    );
  end

  // ==========================================================================
  // Probes of documented unit signals
  // ==========================================================================
  wire [NVU_TIME_W-1:0]                  probe_time       = dut.seq_time;
  wire [NVU_PHASE_W-1:0]                 probe_phase      = dut.seq_phase;
  wire                                   probe_rx_start   = dut.seq_rx_start;
  wire                                   probe_rx_on      = dut.seq_rx_on;
  wire                                   probe_frame_end  = dut.seq_frame_end;
  wire                                   probe_abort      = dut.seq_abort;
  wire                                   probe_nco_load   = dut.cfo_nco_load;
  wire [NVU_NCO_W-1:0]                   probe_nco_word   = dut.cfo_nco_word;
  wire                                   probe_detect     = dut.acq_detect;
  wire [NVU_TIME_W-1:0]                  probe_peak_time  = dut.acq_peak_time;
  wire [6:0]                             probe_slot       = dut.acq_slot;
  wire [23:0]                            probe_noise      = dut.acq_noise;
  wire [NVU_LANES*NVU_SMP_W-1:0]         probe_rfe_i      [NVU_CHAINS];
  wire [NVU_LANES*NVU_SMP_W-1:0]         probe_rfe_q      [NVU_CHAINS];
  wire                                   probe_rfe_valid  [NVU_CHAINS];
  wire [NVU_CYC_W-1:0]                   probe_rfe_cyc    [NVU_CHAINS];
  wire [NVU_CHAINS*NVU_NCO_W-1:0]        probe_nco_phase  = dut.rfe_nco_phase;
  wire [NVU_CHAINS*NVU_COUNT_W-1:0]      probe_clip_cnt   = dut.rfe_clip_cnt;
  wire [NVU_CODE_W-1:0]                  probe_code       = dut.host_code;
  wire                                   probe_prf        = dut.cfg_prf;
  wire                                   probe_code_len   = dut.cfg_code_len;
  wire                                   probe_chain      = dut.cfg_chain;
  wire [NVU_TIMEOUT_W-1:0]               probe_pto        = dut.cfg_pto;
  wire [NVU_TIMEOUT_W-1:0]               probe_sfdto      = dut.cfg_sfdto;

  // Both chains share one vector, chain 0 in the low half.
  for (genvar c = 0; c < NVU_CHAINS; c++) begin : rfe_probe
    assign probe_rfe_i[c]     = dut.rfe_i[c*NVU_LANES*NVU_SMP_W+:NVU_LANES*NVU_SMP_W];
    assign probe_rfe_q[c]     = dut.rfe_q[c*NVU_LANES*NVU_SMP_W+:NVU_LANES*NVU_SMP_W];
    assign probe_rfe_valid[c] = dut.rfe_valid[c];
    assign probe_rfe_cyc[c]   = dut.rfe_cyc[c*NVU_CYC_W+:NVU_CYC_W];
  end

  // ==========================================================================
  // Settings and bookkeeping
  // ==========================================================================
  string      test_name;
  string      out_dir;
  int         seed_value;
  int         fd;
  longint     cycle = 0;
  int         failures = 0;
  int         checks = 0;
  bit         trace_on = 1'b0;

  int         prf;
  int         code_len;
  int         chain;
  int         spread;
  int         symbol;
  int         lc;
  int         combine = 8;
  int         cfar = 8'h40;
  logic [255:0] code_words;

  // Channel truth
  longint     preamble_start;
  real        path_delay;
  real        offset_ppm;
  longint     time_offset = 0;
  bit         time_known = 1'b0;

  // Detection seen on the probes
  longint     detect_cycle = -1;
  logic [39:0] detect_time;
  int         detect_slot;
  int         detect_noise;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYC) begin
      fail("watchdog", "", "");
      $fatal(1, "watchdog");
    end
  end

  function automatic void fail(string what, string expected, string seen);
    $display("TEST FAILED: %s, prf %0d, code %0d, chain %0d, seed %0d, cycle %0d, %s: expected %s, seen %s",
             test_name, prf, code_len, chain, seed_value, cycle, what, expected, seen);
    failures++;
  endfunction

  function automatic void check(string what, longint expected, longint seen);
    checks++;
    if (expected != seen) fail(what, $sformatf("%0d", expected), $sformatf("%0d", seen));
  endfunction

  // ==========================================================================
  // Port trace and time map
  // ==========================================================================
  // ADC channel sample n is at system time 128 (n + 8 time_offset).
  always @(posedge clk) begin
    logic signed [7:0]           code;
    logic signed [NVU_NCO_W-1:0] word;
    logic signed [NVU_SMP_W-1:0] sample;
    if (rst_n && adc_cycle >= 0 && !$isunknown(probe_time)) begin
      longint offset;
      offset = longint'(probe_time[NVU_TIME_W-1:NVU_CYC_LSB]) - adc_cycle;
      if (time_known && offset != time_offset && trace_on)
        fail("ADC to system time map", $sformatf("%0d", time_offset), $sformatf("%0d", offset));
      time_offset = offset;
      time_known  = 1'b1;
    end
    if (trace_on && probe_detect === 1'b1 && detect_cycle < 0) begin
      detect_cycle = cycle;
      detect_time  = probe_peak_time;
      detect_slot  = int'(probe_slot);
      detect_noise = int'(probe_noise);
    end
    if (trace_on && fd != 0) begin
      word = probe_nco_word;
      $fwrite(fd, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", cycle,
              probe_time[NVU_TIME_W-1:NVU_CYC_LSB], probe_rx_start, probe_rx_on, probe_phase,
              probe_abort, probe_frame_end, probe_detect, probe_nco_load, word, afe_gain);
      for (int c = 0; c < NVU_CHAINS; c++)
        for (int k = 0; k < NVU_LANES; k++) begin
          code = adc_i[(c*NVU_LANES+k)*NVU_ADC_W+:NVU_ADC_W];
          $fwrite(fd, " %0d", code);
          code = adc_q[(c*NVU_LANES+k)*NVU_ADC_W+:NVU_ADC_W];
          $fwrite(fd, " %0d", code);
        end
      $fwrite(fd, " %0d", adc_cycle);
      for (int c = 0; c < NVU_CHAINS; c++) begin
        $fwrite(fd, " %0d %0d", probe_rfe_valid[c], probe_rfe_cyc[c]);
        for (int k = 0; k < NVU_LANES; k++) begin
          sample = probe_rfe_i[c][k*NVU_SMP_W+:NVU_SMP_W];
          $fwrite(fd, " %0d", sample);
          sample = probe_rfe_q[c][k*NVU_SMP_W+:NVU_SMP_W];
          $fwrite(fd, " %0d", sample);
        end
      end
      $fwrite(fd, " %0d %0d %0d %0d\n", probe_nco_phase[NVU_NCO_W-1:0],
              probe_nco_phase[2*NVU_NCO_W-1:NVU_NCO_W], probe_clip_cnt[NVU_COUNT_W-1:0],
              probe_clip_cnt[2*NVU_COUNT_W-1:NVU_COUNT_W]);
    end
  end

  // ==========================================================================
  // Host access
  // ==========================================================================
  task automatic write_reg(logic [15:0] address, logic [31:0] data);
    logic err;
    host.apb_write(address, data, 4'hF, err);
    if (err) fail($sformatf("pslverr on write 0x%03h", address), "0", "1");
  endtask

  task automatic read_reg(logic [15:0] address, output logic [31:0] data);
    logic err;
    host.apb_read(address, data, err);
    if (err) fail($sformatf("pslverr on read 0x%03h", address), "0", "1");
  endtask

  function automatic bit is_square(int value, int modulus);
    for (int x = 1; x < modulus; x++) if ((x * x) % modulus == value) return 1'b1;
    return 1'b0;
  endfunction

  // Channel settings for the float model in the post-check
  function automatic void describe_channel();
    $fwrite(fd, "#channel %0d %0d %.17g %.17g %.17g %0d %.17g %0d %.17g %.17g\n", chan.latency,
            chan.reference, chan.ppm, chan.carrier_ratio, chan.sigma, chan.sigma_start,
            chan.sigma_level, chan.seed, chan.antenna_phase[0], chan.antenna_phase[1]);
    for (int p = 0; p < chan.path_count; p++)
      $fwrite(fd, "#path%0d %.17g %.17g %.17g\n", p, chan.path_delay[p], chan.path_gain_i[p],
              chan.path_gain_q[p]);
    $fwrite(fd, "#preamble %0d %0d %0d %0d %0d\n", chan.synth_on, chan.synth_start, chan.synth_lc,
            chan.synth_spread, chan.synth_psr);
  endfunction

  int expected_pto;
  int expected_sfdto;
  int nco_init = 0;

  task automatic configure(int agc_cfg, int pto, int sfdto);
    expected_pto = pto;
    expected_sfdto = sfdto;
    $fwrite(fd, "#agc_cfg %0d\n#dc_cfg 8\n", agc_cfg);
    spread = prf ? 2 : 4;
    lc = code_len ? 127 : 31;
    symbol = spread * lc;
    code_words = '0;
    for (int i = 1; i < lc; i++) code_words[2*i+:2] = is_square(i, lc) ? 2'b01 : 2'b11;

    for (int w = 0; w < NVU_CODE_WORDS; w++)
      write_reg(NVU_REG_CODE0 + 16'(4 * w), code_words[32*w+:32]);
    write_reg(NVU_REG_SFD_TABLE, 32'h0000F473);
    write_reg(NVU_REG_MODE, (prf << NVU_MODE_PRF) | (code_len << NVU_MODE_CODE_LEN)
              | (chain << NVU_MODE_CHAIN));
    write_reg(NVU_REG_PSR, 32'd1024);
    write_reg(NVU_REG_ACQ_CFG, 32'(combine | (cfar << NVU_ACQ_CFAR_LSB)));
    write_reg(NVU_REG_AGC_CFG, 32'(agc_cfg));
    write_reg(NVU_REG_PTO, 32'(pto));
    write_reg(NVU_REG_SFDTO, 32'(sfdto));
    write_reg(NVU_REG_NCO_INIT, 32'(nco_init) & 32'h00FF_FFFF);
    write_reg(NVU_REG_IRQ_EN, 32'h3FFFF);
    write_reg(NVU_REG_CTRL, 32'(1 << NVU_CTRL_COMMIT));
    read_back(NVU_REG_PTO, 32'(pto));
    read_back(NVU_REG_SFDTO, 32'(sfdto));
    read_back(NVU_REG_AGC_CFG, 32'(agc_cfg));
    read_back(NVU_REG_MODE, (prf << NVU_MODE_PRF) | (code_len << NVU_MODE_CODE_LEN)
              | (chain << NVU_MODE_CHAIN));
  endtask

  task automatic read_back(logic [15:0] address, logic [31:0] expected);
    logic [31:0] value;
    read_reg(address, value);
    check($sformatf("read-back of 0x%03h", address), expected, value);
  endtask

  // ==========================================================================
  // Channel setup
  // ==========================================================================
  // Preamble from sample start on, one path, offset referred to that sample
  function automatic void channel_preamble(longint start, real delay, real amplitude,
                                           real ppm, real sigma);
    real angle;
    angle = 6.2831853 * real'($urandom_range(999)) / 1000.0;
    preamble_start = start;
    path_delay     = delay;
    offset_ppm     = ppm;
    chan.set_path(0, delay, amplitude * $cos(angle), amplitude * $sin(angle));
    chan.set_offset(ppm, start);
    chan.antenna_phase[1] = 6.2831853 * real'($urandom_range(999)) / 1000.0;
    chan.set_noise(sigma, longint'(seed_value) * 7919 + 1);
    chan.set_preamble(code_words, lc, spread, 1024, 32'h0000F473, 8, start);
  endfunction

  // System time, in time units, at which symbol q of the preamble arrives
  function automatic real arrival_time(longint q);
    real sample;
    sample = real'(chan.latency) + real'(preamble_start)
           + real'(q * symbol) / (1.0 + offset_ppm * 1e-6) + path_delay;
    return 128.0 * (sample + 8.0 * real'(time_offset));
  endfunction

  // Table and active-set buses once the reception runs
  task automatic check_config_buses();
    checks++;
    if (probe_code !== code_words)
      fail("host_code bus against the CODE registers", $sformatf("%h", code_words),
           $sformatf("%h", probe_code));
    check("cfg_prf", prf, probe_prf);
    check("cfg_code_len", code_len, probe_code_len);
    check("cfg_chain", chain, probe_chain);
    check("cfg_pto", expected_pto, probe_pto);
    check("cfg_sfdto", expected_sfdto, probe_sfdto);
  endtask

  task automatic start_rx();
    write_reg(NVU_REG_CTRL, 32'(1 << NVU_CTRL_RX_START));
    repeat (8) @(posedge clk);
    check_config_buses();
  endtask

  // ==========================================================================
  // Events and results
  // ==========================================================================
  task automatic wait_event(int bit_index, int limit, output bit seen);
    logic [31:0] pending;
    longint      deadline;
    deadline = cycle + limit;
    seen = 1'b0;
    while (cycle < deadline) begin
      if (irq) begin
        read_reg(NVU_REG_IRQ_PEND, pending);
        if (pending[bit_index]) begin
          seen = 1'b1;
          return;
        end
      end
      @(posedge clk);
    end
  endtask

  // Coarse peak time against the channel: the arrival of code element 0
  // lies in the L samples of the slot, widened by one sample of pulse spread.
  task automatic check_peak_time();
    real    sample;
    real    error;
    longint q;
    sample = real'(detect_time) / 128.0;
    q = longint'($floor((sample - arrival_time(0) / 128.0) / real'(symbol) + 0.5));
    error = arrival_time(q) / 128.0 - sample;
    checks++;
    if (error < -1.0 || error > real'(spread) + 1.0)
      fail("acq_peak_time against the true delay",
           $sformatf("arrival in [-1, %0d] samples", spread + 1),
           $sformatf("%.2f samples (peak time %0d, symbol %0d)", error, detect_time, q));
    $fwrite(fd, "#timing_error %.4f\n", error);
  endtask

  // Statistics of a failed reception, once the result set has them
  task automatic read_results();
    logic [31:0] value;
    longint      deadline;
    deadline = cycle + 200;
    do begin
      read_reg(NVU_REG_RES_FRAME, value);
    end while (!value[NVU_RES_STATS_VALID] && cycle < deadline);
    $fwrite(fd, "#res_frame %0d\n", value);
    check("RES_FRAME.STATS_VALID after the failure", 1, value[NVU_RES_STATS_VALID]);
    check("RES_FRAME.FAILED after the failure", 1, value[NVU_RES_FAILED]);
    check("RES_FRAME.IS_TX", 0, value[NVU_RES_IS_TX]);
    read_reg(NVU_REG_ACQ_NOISE, value);
    $fwrite(fd, "#acq_noise %0d\n", value);
    read_reg(NVU_REG_CLIP_CNT, value);
    $fwrite(fd, "#clip_cnt %0d %0d\n", value[15:0], value[31:16]);
    read_reg(NVU_REG_AGC_STAT, value);
    $fwrite(fd, "#agc_stat %0d %0d %0d\n", value[4:0], value[12:8], value[23:16]);
    $fwrite(fd, "#adc_clips %0d %0d\n", afe.adc.clip_count[0], afe.adc.clip_count[1]);
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  // Detection and coarse timing in one mode, LOS with offset and noise. The
  // NCO starts from a word that removes most of the carrier offset, so the
  // rotator runs with a nonzero word.
  task automatic test_acq();
    bit     seen;
    longint start;
    real    ppm;
    ppm = real'($urandom_range(800)) / 10.0 - 40.0;
    nco_init = $rtoi(ppm * 1e-6 * chan.carrier_ratio * 16777216.0);
    configure(32'h18571000, 20000, 3000);
    start = 8 * (cycle + 40 + $urandom_range(symbol / 8)) + $urandom_range(7);
    channel_preamble(start, real'($urandom_range(4000)) / 1000.0 + 2.0, 40.0, ppm, 12.0);
    describe_channel();
    trace_on = 1'b1;
    start_rx();
    wait_event(NVU_EVT_DETECT, 40 * combine * symbol / 8 + 2000, seen);
    checks++;
    if (!seen) begin
      fail("DETECT event", "1", "0");
      return;
    end
    check_peak_time();
    wait_event(NVU_EVT_SFDTO, 4000, seen);
    checks++;
    if (!seen) fail("SFDTO event after detection", "1", "0");
    read_results();
  endtask

  // Loud noise that steps the gain down, then quiet noise that steps it up
  task automatic test_agc_noise();
    bit     seen;
    logic [31:0] value;
    // The timeout depends on the symbol length, which configure() sets, so it is set here first
    symbol = (prf ? 2 : 4) * (code_len ? 127 : 31);
    configure(32'h18571001, 40 * combine * symbol / 8, 0);
    chan.set_noise(40.0, longint'(seed_value) * 7919 + 3);
    chan.set_noise_step(8 * (cycle + 1500), 8.0);
    describe_channel();
    trace_on = 1'b1;
    start_rx();
    wait_event(NVU_EVT_PTO, 45 * combine * symbol / 8 + 2000, seen);
    checks++;
    if (!seen) fail("PTO event", "1", "0");
    read_reg(NVU_REG_IRQ_PEND, value);
    check("DETECT event without a preamble", 0, value[NVU_EVT_DETECT]);
    checks++;
    if (detect_cycle >= 0)
      fail("acq_detect without a preamble", "none", $sformatf("cycle %0d", detect_cycle));
    read_results();
    read_reg(NVU_REG_AGC_STAT, value);
    checks++;
    if (value[23:16] == 0) fail("AGC steps during the test", ">0", "0");
  endtask

  // Strong preamble arriving during hunting steps the gain down
  task automatic test_agc_preamble();
    bit     seen;
    logic [31:0] value;
    longint start;
    configure(32'h18571001, 20000, 3000);
    start = 8 * (cycle + 300 + $urandom_range(symbol / 8)) + $urandom_range(7);
    channel_preamble(start, real'($urandom_range(4000)) / 1000.0 + 2.0, 200.0,
                     real'($urandom_range(800)) / 10.0 - 40.0, 10.0);
    describe_channel();
    trace_on = 1'b1;
    start_rx();
    wait_event(NVU_EVT_DETECT, 40 * combine * symbol / 8 + 4000, seen);
    checks++;
    if (!seen) begin
      fail("DETECT event", "1", "0");
      return;
    end
    check_peak_time();
    wait_event(NVU_EVT_SFDTO, 4000, seen);
    checks++;
    if (!seen) fail("SFDTO event after detection", "1", "0");
    read_results();
    read_reg(NVU_REG_AGC_STAT, value);
    checks++;
    if (value[23:16] == 0) fail("AGC steps during the test", ">0", "0");
  endtask

  // AGC off and a strong signal: the clip counters follow the ADC
  task automatic test_clip();
    bit     seen;
    longint start;
    configure(32'h18571000, 20000, 2000);
    start = 8 * (cycle + 40) + $urandom_range(7);
    channel_preamble(start, 3.4, 150.0, 5.0, 30.0);
    afe.adc.clear_clips();
    describe_channel();
    trace_on = 1'b1;
    start_rx();
    wait_event(NVU_EVT_DETECT, 40 * combine * symbol / 8 + 2000, seen);
    wait_event(NVU_EVT_SFDTO, 4000, seen);
    checks++;
    if (!seen) fail("SFDTO event", "1", "0");
    read_results();
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "rx_acq";
    if (!$value$plusargs("outdir=%s", out_dir)) out_dir = ".";
    if (!$value$plusargs("prf=%d", prf)) prf = 0;
    if (!$value$plusargs("code=%d", code_len)) code_len = 0;
    if (!$value$plusargs("chain=%d", chain)) chain = 0;
    if (!$value$plusargs("verilator+seed+%d", seed_value)) seed_value = 0;
    fd = $fopen({out_dir, "/rx_trace.txt"}, "w");
    if (fd == 0) $fatal(1, "cannot open %s/rx_trace.txt", out_dir);
    $fwrite(fd, "#test %s\n#seed %0d\n#mode %0d %0d %0d %0d %0d\n", test_name, seed_value, prf,
            code_len, chain, combine, cfar);

    repeat (6) @(posedge clk);
    rst_n <= 1'b1;
    repeat (6) @(posedge clk);

    case (test_name)
      "rx_acq":          test_acq();
      "rx_agc_noise":    test_agc_noise();
      "rx_agc_preamble": test_agc_preamble();
      "rx_clip":         test_clip();
      default: fail("test name", "known", test_name);
    endcase

    if (detect_cycle >= 0)
      $fwrite(fd, "#detect %0d %0d %0d %0d\n", detect_cycle, detect_time, detect_slot, detect_noise);
    $fwrite(fd, "#code %h\n#checks %0d\n#end\n", code_words, checks);
    $fclose(fd);
    fd = 0;
    if (failures == 0 && checks > 0) $display("TEST PASSED");
    $finish;
  end

endmodule
