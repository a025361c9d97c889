// ============================================================================
// nvu_sts_tb.sv : unit bench for nvu_sts
// ============================================================================

`timescale 1ns / 1ps

module nvu_sts_tb;

  `include "nvu_params.vh"

  localparam real    CLK_NS       = 16.0256;
  localparam longint TAG_BASE     = 64'd5000;
  localparam integer LEAD_CYC     = 120;
  localparam integer SLIP_GAP     = 300;
  localparam integer DONE_WAIT    = 200;
  localparam integer SMP_MAX      = 511;
  localparam integer SMP_MIN      = -512;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  logic                                  clk = 1'b0;
  logic                                  rst_n = 1'b1;

  logic [NVU_PHASE_W-1:0]                seq_phase = NVU_PH_IDLE;
  logic                                  seq_abort = 1'b0;
  logic                                  seq_tx_start = 1'b0;
  logic                                  seq_rx_start = 1'b0;
  logic                                  cfg_prf = 1'b0;
  logic [NVU_STSSEG_W-1:0]               cfg_sts_segs = NVU_STS_ONE;
  logic [7:0]                            cfg_sts_offset = '0;
  logic [31:0]                           cfg_sts_frame = '0;
  logic                                  cfg_chain = 1'b0;
  logic [127:0]                          host_sts_key = '0;
  logic [127:0]                          host_sts_iv = '0;
  logic [1:0]                            tx_sts_take = '0;
  logic [NVU_CHAINS*NVU_LANES*NVU_SMP_W-1:0] rfe_dly_i = '0;
  logic [NVU_CHAINS*NVU_LANES*NVU_SMP_W-1:0] rfe_dly_q = '0;
  logic [NVU_CHAINS-1:0]                 rfe_dly_valid = '0;
  logic [NVU_CHAINS*NVU_CYC_W-1:0]       rfe_dly_cyc = '0;
  logic [NVU_CHAINS-1:0]                 rfe_dly_slip = '0;
  logic [NVU_CHAINS-1:0]                 rfe_dly_slip_dir = '0;
  logic [NVU_CHAINS*NVU_LANE_W-1:0]      rfe_dly_slip_lane = '0;
  logic                                  sfd_confirm = 1'b0;
  logic [NVU_TIME_W-1:0]                 sfd_rmarker = '0;
  logic                                  sfd_rmarker_skip = 1'b0;

  logic [1:0]                            sts_tx_bits;
  logic                                  sts_tx_valid;
  logic                                  sts_cir_valid;
  logic [5:0]                            sts_cir_tap;
  logic [NVU_CHAINS*NVU_CIR_W-1:0]       sts_cir_i;
  logic [NVU_CHAINS*NVU_CIR_W-1:0]       sts_cir_q;
  logic                                  sts_done;
  logic                                  sts_sat;
  logic                                  sts_part_valid;
  logic [NVU_CHAINS*NVU_CIR_W-1:0]       sts_part_i;
  logic [NVU_CHAINS*NVU_CIR_W-1:0]       sts_part_q;
  logic                                  sts_underrun;
  logic                                  sts_busy;

  always #(CLK_NS / 2.0) clk = ~clk;
  initial #1 rst_n = 1'b0;

  nvu_sts dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .seq_phase        (seq_phase),
      .seq_abort        (seq_abort),
      .seq_tx_start     (seq_tx_start),
      .seq_rx_start     (seq_rx_start),
      .cfg_prf          (cfg_prf),
      .cfg_sts_segs     (cfg_sts_segs),
      .cfg_sts_offset   (cfg_sts_offset),
      .cfg_sts_frame    (cfg_sts_frame),
      .cfg_chain        (cfg_chain),
      .host_sts_key     (host_sts_key),
      .host_sts_iv      (host_sts_iv),
      .tx_sts_take      (tx_sts_take),
      .sts_tx_bits      (sts_tx_bits),
      .sts_tx_valid     (sts_tx_valid),
      .rfe_dly_i        (rfe_dly_i),
      .rfe_dly_q        (rfe_dly_q),
      .rfe_dly_valid    (rfe_dly_valid),
      .rfe_dly_cyc      (rfe_dly_cyc),
      .rfe_dly_slip     (rfe_dly_slip),
      .rfe_dly_slip_dir (rfe_dly_slip_dir),
      .rfe_dly_slip_lane(rfe_dly_slip_lane),
      .sfd_confirm      (sfd_confirm),
      .sfd_rmarker      (sfd_rmarker),
      .sfd_rmarker_skip (sfd_rmarker_skip),
      .sts_cir_valid    (sts_cir_valid),
      .sts_cir_tap      (sts_cir_tap),
      .sts_cir_i        (sts_cir_i),
      .sts_cir_q        (sts_cir_q),
      .sts_done         (sts_done),
      .sts_sat          (sts_sat),
      .sts_part_valid   (sts_part_valid),
      .sts_part_i       (sts_part_i),
      .sts_part_q       (sts_part_q),
      .sts_underrun     (sts_underrun),
      .sts_busy         (sts_busy)
  );

  // ==========================================================================
  // Run context
  // ==========================================================================
  string  test_name;
  string  seed_name;
  string  out_dir;
  int     fd = 0;
  int     failures = 0;
  longint cycle = 0;
  int     segments = 1;
  int     spacing = 8;
  int     offset = 0;
  int     true_tap = 20;
  int     amplitude = 60;
  int     noise = 40;
  int     slips = 1;
  int     rmarker_skip = 0;
  longint watchdog = 400000;

  function automatic void fail(string what, string expected, string seen);
    failures++;
    if (failures <= 20)
      $display("TEST FAILED: %s: %s, mode P=%0d G=%0d O=%0d, seed %s, cycle %0d, expected %s, seen %s",
               test_name, what, spacing, segments, offset, seed_name, cycle, expected, seen);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog) begin
      $display("TEST FAILED: %s: watchdog, seed %s, cycle %0d", test_name, seed_name, cycle);
      $fatal(1, "watchdog");
    end
  end

  function automatic int segment_count();
    return (cfg_sts_segs == NVU_STS_FOUR) ? 4 : int'(cfg_sts_segs);
  endfunction

  function automatic int pulses();
    return segment_count() * NVU_STS_ACTIVE / spacing;
  endfunction

  // ==========================================================================
  // Monitors
  // ==========================================================================
  bit     underrun_seen = 1'b0;
  bit     done_seen = 1'b0;
  longint done_cycle = -1;
  int     stream_taps = 0;
  int     part_count = 0;

  always @(negedge clk) begin
    if (rst_n === 1'b1) begin
      if (sts_underrun === 1'b1) begin
        underrun_seen = 1'b1;
        fail("keystream underrun", "none", "sts_underrun");
      end
      if (sts_cir_valid === 1'b1) begin
        logic signed [NVU_CIR_W-1:0] tap_value [4];
        tap_value[0] = sts_cir_i[0+:NVU_CIR_W];
        tap_value[1] = sts_cir_q[0+:NVU_CIR_W];
        tap_value[2] = sts_cir_i[NVU_CIR_W+:NVU_CIR_W];
        tap_value[3] = sts_cir_q[NVU_CIR_W+:NVU_CIR_W];
        if (fd != 0)
          $fdisplay(fd, "O %0d %0d %0d %0d %0d", sts_cir_tap, tap_value[0], tap_value[1],
                    tap_value[2], tap_value[3]);
        stream_taps++;
      end
      if (sts_part_valid === 1'b1) part_count++;
      if (sts_done === 1'b1) begin
        done_seen = 1'b1;
        done_cycle = cycle;
      end
    end
  end

  // ==========================================================================
  // Transmit keystream
  // ==========================================================================
  // Takes every keystream bit of the frame at a random rate that sts_tx_valid
  // allows, so the bits can be checked against AES-CTR by the model.
  bit tx_bits [$];

  task automatic take_keystream(int count, int rate);
    seq_phase <= NVU_PH_TX_SHR;
    @(posedge clk);
    seq_tx_start <= 1'b1;
    @(posedge clk);
    seq_tx_start <= 1'b0;
    repeat (40) @(posedge clk);
    seq_phase <= NVU_PH_TX_STS;
    tx_bits.delete();
    while (tx_bits.size() < count) begin
      int take;
      @(negedge clk);
      take = 0;
      if (sts_tx_valid === 1'b1) take = ($urandom_range(99) < rate) ? 2 : $urandom_range(1);
      if (take > count - tx_bits.size()) take = count - tx_bits.size();
      for (int b = 0; b < take; b++) tx_bits.push_back(sts_tx_bits[b]);
      tx_sts_take <= 2'(take);
      @(posedge clk);
      #1 tx_sts_take <= '0;
    end
    @(posedge clk);
    seq_phase <= NVU_PH_IDLE;
    repeat (4) @(posedge clk);
    if (fd != 0) begin
      string line;
      line = "K ";
      foreach (tx_bits[m]) line = {line, tx_bits[m] ? "1" : "0"};
      $fdisplay(fd, "%s", line);
    end
  endtask

  // ==========================================================================
  // Receive stream
  // ==========================================================================
  real    phase [NVU_CHAINS];
  longint rmarker_sample;

  function automatic int clamp(int value);
    if (value > SMP_MAX) return SMP_MAX;
    if (value < SMP_MIN) return SMP_MIN;
    return value;
  endfunction

  // Nominal signal: pulse m at position 512 + 33,280 g + P j + true_tap + offset
  function automatic int signal_sign(longint position);
    longint r;
    longint g;
    longint j;
    r = position - NVU_STS_GAP - longint'(offset) - longint'(true_tap);
    if (r < 0) return 0;
    g = r / (NVU_STS_GAP + NVU_STS_ACTIVE);
    r = r % (NVU_STS_GAP + NVU_STS_ACTIVE);
    if (g >= segment_count() || r % spacing != 0 || r >= NVU_STS_ACTIVE) return 0;
    j = g * (NVU_STS_ACTIVE / spacing) + r / spacing;
    if (j >= tx_bits.size()) return 0;
    return tx_bits[j] ? -1 : 1;
  endfunction

  task automatic drive_cycle(longint tag, bit slip, bit slip_dir, int slip_lane);
    string line;
    line = $sformatf("S %0d %0d %0d %0d", tag, slip, slip_dir, slip_lane);
    for (int c = 0; c < NVU_CHAINS; c++) begin
      for (int k = 0; k < NVU_LANES; k++) begin
        int     sign;
        int     value_i;
        int     value_q;
        longint position;
        position = 8 * tag + k - rmarker_sample;
        sign = signal_sign(position);
        value_i = clamp(int'(real'(sign * amplitude) * $cos(phase[c]))
                        + ((noise > 0) ? int'($urandom_range(2 * noise)) - noise : 0));
        value_q = clamp(int'(real'(sign * amplitude) * $sin(phase[c]))
                        + ((noise > 0) ? int'($urandom_range(2 * noise)) - noise : 0));
        rfe_dly_i[(c*NVU_LANES+k)*NVU_SMP_W+:NVU_SMP_W] <= NVU_SMP_W'(value_i);
        rfe_dly_q[(c*NVU_LANES+k)*NVU_SMP_W+:NVU_SMP_W] <= NVU_SMP_W'(value_q);
        line = {line, $sformatf(" %0d %0d", value_i, value_q)};
      end
      rfe_dly_cyc[c*NVU_CYC_W+:NVU_CYC_W]         <= NVU_CYC_W'(tag);
      rfe_dly_slip_lane[c*NVU_LANE_W+:NVU_LANE_W] <= NVU_LANE_W'(slip_lane);
    end
    rfe_dly_valid    <= '1;
    rfe_dly_slip     <= {NVU_CHAINS{slip}};
    rfe_dly_slip_dir <= {NVU_CHAINS{slip_dir}};
    if (fd != 0) $fdisplay(fd, "%s", line);
  endtask

  // Hunting, SFD confirmation and the STS; stops early on an abort request
  task automatic receive(int abort_at);
    longint tag;
    longint last_position;
    longint confirm_tag;
    longint next_slip;
    int     slip_count;

    seq_phase <= NVU_PH_RX_HUNT;
    @(posedge clk);
    seq_rx_start <= 1'b1;
    @(posedge clk);
    seq_rx_start <= 1'b0;

    // RMARKER LEAD_CYC cycles ahead of the confirm on the delayed stream
    tag = TAG_BASE;
    confirm_tag = TAG_BASE + 40;
    rmarker_sample = 8 * (confirm_tag + LEAD_CYC) + $urandom_range(7);
    last_position = longint'(33280 * (segment_count() - 1) + 32768 - spacing + 575 + offset);
    next_slip = confirm_tag + LEAD_CYC + 30 + $urandom_range(200);
    slip_count = 0;
    if (fd != 0)
      $fdisplay(fd, "#rx rmarker %0d skip %0d", rmarker_sample, rmarker_skip);

    forever begin
      bit slip;
      bit slip_dir;
      int slip_lane;
      slip = 1'b0;
      slip_dir = 1'b0;
      slip_lane = 0;

      // one slip before the RMARKER, which the unit must leave to the SFD unit
      if (tag == confirm_tag + LEAD_CYC - 6 && slips > 0 && rmarker_skip == 0) begin
        slip = 1'b1;
        slip_dir = $urandom_range(1);
        slip_lane = $urandom_range(7);
      end

      // or a SKIP at the RMARKER's own sample, which the SFD unit has folded into sfd_rmarker
      if (rmarker_skip != 0 && 8 * tag + 7 >= rmarker_sample + 1 && 8 * tag <= rmarker_sample + 1)
      begin
        slip = 1'b1;
        slip_dir = NVU_SLIP_SKIP;
        slip_lane = int'((rmarker_sample + 1) % 8);
      end
      if (tag == next_slip && slip_count < slips) begin
        slip = 1'b1;
        slip_dir = $urandom_range(1);
        slip_lane = $urandom_range(7);
        slip_count++;
        next_slip = tag + SLIP_GAP + $urandom_range(3000);
      end
      @(negedge clk);
      drive_cycle(tag, slip, slip_dir, slip_lane);
      sfd_confirm <= (tag == confirm_tag);
      if (tag == confirm_tag) begin
        sfd_rmarker      <= NVU_TIME_W'(rmarker_sample * 128);
        sfd_rmarker_skip <= 1'(rmarker_skip);
        seq_phase   <= NVU_PH_RX_SFD;
      end
      if (tag == confirm_tag + 3) seq_phase <= NVU_PH_RX_STS;
      if (abort_at > 0 && tag == confirm_tag + abort_at) begin
        seq_abort <= 1'b1;
        seq_phase <= NVU_PH_ABORT;
        @(negedge clk);
        seq_abort <= 1'b0;
        rfe_dly_valid <= '0;
        return;
      end
      tag++;
      if (8 * tag - rmarker_sample > last_position + 64 && done_seen) break;
      if (8 * tag - rmarker_sample > last_position + 64 + 8 * DONE_WAIT) break;
    end
    @(negedge clk);
    rfe_dly_valid <= '0;
    rfe_dly_slip  <= '0;
    seq_phase     <= NVU_PH_RX_PHR;
    repeat (8) @(negedge clk);
    seq_phase <= NVU_PH_IDLE;
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  task automatic configure();
    int prf;
    int code;
    if (!$value$plusargs("prf=%d", prf)) prf = 0;
    if (!$value$plusargs("segs=%d", code)) code = 1;
    if (!$value$plusargs("offset=%d", offset)) offset = -20;
    void'($value$plusargs("tap=%d", true_tap));
    void'($value$plusargs("amp=%d", amplitude));
    void'($value$plusargs("noise=%d", noise));
    void'($value$plusargs("slips=%d", slips));
    void'($value$plusargs("rmskip=%d", rmarker_skip));
    cfg_prf        = prf[0];
    spacing        = prf ? 4 : 8;
    cfg_sts_segs   = (code == 4) ? NVU_STS_FOUR : NVU_STSSEG_W'(code);
    segments       = segment_count();
    cfg_sts_offset = 8'(offset);
    cfg_sts_frame  = $urandom();
    host_sts_key   = {$urandom(), $urandom(), $urandom(), $urandom()};
    host_sts_iv    = {$urandom(), $urandom(), $urandom(), $urandom()};
    if ($test$plusargs("ivwrap")) host_sts_iv = {96'hFFFF_FFFF_FFFF_FFFF_FFFF_FFFF, 32'hFFFF_FFF0};
    phase[0] = 6.2831853 * real'($urandom_range(999)) / 1000.0;
    phase[1] = 6.2831853 * real'($urandom_range(999)) / 1000.0;
    if ($test$plusargs("phase0")) phase = '{0.0, 3.1415927};
    if (fd != 0)
      $fdisplay(fd, "#config prf %0d segs %0d offset %0d frame %0d key %032h iv %032h tap %0d",
                prf, segments, offset, cfg_sts_frame, host_sts_key, host_sts_iv, true_tap);
  endtask

  task automatic check_stream(bit expect_done);
    if (expect_done) begin
      if (!done_seen) fail("sts_done after the last window", "sts_done", "none");
      if (stream_taps != NVU_STS_TAPS)
        fail("streamed taps", $sformatf("%0d", NVU_STS_TAPS), $sformatf("%0d", stream_taps));
      if (part_count != 32 * segments)
        fail("partial sums per frame", $sformatf("%0d", 32 * segments),
             $sformatf("%0d", part_count));
    end else if (done_seen || stream_taps != 0)
      fail("no stream after an abort", "none", $sformatf("%0d taps", stream_taps));
    if (fd != 0) $fdisplay(fd, "#sat %0d", sts_sat);
  endtask

  task automatic run_test();
    int rate;
    if (!$value$plusargs("rate=%d", rate)) rate = 70;
    configure();
    case (test_name)
      "keystream": take_keystream(pulses(), rate);
      "cir", "sat": begin
        take_keystream(pulses(), rate);
        receive(0);
        check_stream(1'b1);
      end
      "abort": begin
        int abort_at;
        take_keystream(pulses(), rate);
        abort_at = LEAD_CYC + 64 + $urandom_range(2000);
        receive(abort_at);
        @(posedge clk);
        #1;
        if (sts_busy !== 1'b0) fail("idle one cycle after seq_abort", "sts_busy 0", "1");
        repeat (DONE_WAIT) @(posedge clk);
        check_stream(1'b0);
        if (fd != 0) $fdisplay(fd, "#aborted");

        // the unit works again after the abort
        done_seen = 1'b0;
        stream_taps = 0;
        part_count = 0;
        receive(0);
        check_stream(1'b1);
      end
      default: fail("test name", "keystream, cir, sat or abort", test_name);
    endcase
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "cir";
    if (!$value$plusargs("seedname=%s", seed_name)) seed_name = "default";
    if (!$value$plusargs("outdir=%s", out_dir)) out_dir = ".";
    fd = $fopen({out_dir, "/sts_trace.txt"}, "w");
    if (fd == 0) begin
      $display("TEST FAILED: cannot open %s/sts_trace.txt", out_dir);
      $fatal(1, "trace");
    end
    $fdisplay(fd, "#test %s", test_name);
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    run_test();

    if (fd != 0) $fdisplay(fd, "#end");
    $fclose(fd);
    fd = 0;
    if (failures != 0) $fatal(1, "failed");
    $display("TEST PASSED");
    $finish;
  end

endmodule
