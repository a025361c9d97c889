// ============================================================================
// nvu_cir_tb.sv : unit bench for nvu_cir
// ============================================================================

`timescale 1ns / 1ps

module nvu_cir_tb;

  `include "nvu_params.vh"

  localparam real    CLK_NS       = 16.0256;
  localparam integer WATCHDOG_CYC = 60000;
  localparam integer DONE_WAIT    = 4000;
  localparam integer SLIP_GAP     = 264;
  localparam longint TAG_BASE     = 64'd1000;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  logic                                clk = 1'b0;
  logic                                rst_n = 1'b1;

  logic                                seq_abort = 1'b0;
  logic [NVU_PHASE_W-1:0]              seq_phase = NVU_PH_IDLE;
  logic [NVU_LANES*NVU_SMP_W-1:0]      rfe_i = '0;
  logic [NVU_LANES*NVU_SMP_W-1:0]      rfe_q = '0;
  logic                                rfe_valid = 1'b0;
  logic [NVU_CYC_W-1:0]                rfe_cyc = '0;
  logic                                cfg_prf = 1'b0;
  logic                                cfg_code_len = 1'b0;
  logic [3:0]                          cfg_cir_shift = '0;
  logic [NVU_CODE_W-1:0]               host_code = '0;
  logic                                sfd_acc_start = 1'b0;
  logic [NVU_SMPT_W-1:0]               sfd_acc_time = '0;
  logic                                sfd_acc_freeze = 1'b0;
  logic                                sfd_acc_resume = 1'b0;
  logic                                sfd_confirm = 1'b0;
  logic                                sfd_cancel = 1'b0;
  logic                                sfd_restart = 1'b0;
  logic                                cfo_slip = 1'b0;
  logic                                cfo_slip_dir = 1'b0;
  logic [NVU_LANE_W-1:0]               cfo_slip_lane = '0;
  logic                                fp_done = 1'b0;
  logic                                host_pub_en = 1'b0;
  logic                                host_cir_rd = 1'b0;
  logic [NVU_TAP_W-1:0]                host_cir_addr = '0;

  logic [2*NVU_CIR_W-1:0]              cir_host_rdata;
  logic                                cir_host_ready;
  logic                                cir_dsp_valid;
  logic [NVU_TAP_W-1:0]                cir_dsp_tap;
  logic [NVU_CIR_W-1:0]                cir_dsp_i;
  logic [NVU_CIR_W-1:0]                cir_dsp_q;
  logic                                cir_dsp_done;
  logic                                cir_dsp_buf;
  logic                                cir_idle;
  logic [NVU_ACCCNT_W-1:0]             cir_acc_count;
  logic [NVU_ACCCNT_W-1:0]             cir_skip_count;
  logic                                cir_sat;
  logic                                cir_pub_valid;
  logic                                cir_slip_defer;

  always #(CLK_NS / 2.0) clk = ~clk;
  initial #1 rst_n = 1'b0;

  nvu_cir dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .seq_abort     (seq_abort),
      .seq_phase     (seq_phase),
      .rfe_i         (rfe_i),
      .rfe_q         (rfe_q),
      .rfe_valid     (rfe_valid),
      .rfe_cyc       (rfe_cyc),
      .cfg_prf       (cfg_prf),
      .cfg_code_len  (cfg_code_len),
      .cfg_cir_shift (cfg_cir_shift),
      .host_code     (host_code),
      .sfd_acc_start (sfd_acc_start),
      .sfd_acc_time  (sfd_acc_time),
      .sfd_acc_freeze(sfd_acc_freeze),
      .sfd_acc_resume(sfd_acc_resume),
      .sfd_confirm   (sfd_confirm),
      .sfd_cancel    (sfd_cancel),
      .sfd_restart   (sfd_restart),
      .cfo_slip      (cfo_slip),
      .cfo_slip_dir  (cfo_slip_dir),
      .cfo_slip_lane (cfo_slip_lane),
      .fp_done       (fp_done),
      .host_pub_en   (host_pub_en),
      .host_cir_rd   (host_cir_rd),
      .host_cir_addr (host_cir_addr),
      .cir_host_rdata(cir_host_rdata),
      .cir_host_ready(cir_host_ready),
      .cir_dsp_valid (cir_dsp_valid),
      .cir_dsp_tap   (cir_dsp_tap),
      .cir_dsp_i     (cir_dsp_i),
      .cir_dsp_q     (cir_dsp_q),
      .cir_dsp_done  (cir_dsp_done),
      .cir_dsp_buf   (cir_dsp_buf),
      .cir_idle      (cir_idle),
      .cir_acc_count (cir_acc_count),
      .cir_skip_count(cir_skip_count),
      .cir_sat       (cir_sat),
      .cir_pub_valid (cir_pub_valid),
      .cir_slip_defer(cir_slip_defer)
  );

  // ==========================================================================
  // Test settings
  // ==========================================================================
  string       test_name;
  string       out_dir;
  string       require = "";
  int          seed_value;
  int          mode;
  int          fd;
  longint      cycle = 0;
  int          failures = 0;

  // Sample source: 0 random, 1 code structured, 2 full-scale code
  int          source = 1;
  int          amp_i = 90;
  int          amp_q = -40;
  int          echo_i = 30;
  int          echo_q = 25;
  int          echo_delay = 9;
  int          noise = 60;
  longint      origin = 0;
  int          read_rate = 0;
  bit          valid_on = 1'b0;

  // Current accumulation as the bench planned it
  longint      plan_n0;
  longint      plan_offset;
  int          plan_symbol;
  int          plan_spread;
  int          plan_period;
  int          code_elem [128];

  function automatic void fail(string what);
    $display("TEST FAILED: %s, N=%0d, seed %0d, cycle %0d, %s", test_name, plan_symbol,
             seed_value, cycle, what);
    failures++;
  endfunction

  // ==========================================================================
  // Scheduled inputs, keyed by the cycle tag that carries them
  // ==========================================================================
  typedef struct packed {
    logic       start;
    logic [32:0] acc_time;
    logic       freeze;
    logic       resume;
    logic       confirm;
    logic       cancel;
    logic       restart;
    logic       slip;
    logic       slip_dir;
    logic [2:0] slip_lane;
    logic       abort_cmd;
    logic       fp_done;
    logic       pub_en;
    logic       read;
    logic [8:0] read_addr;
  } command_t;

  command_t    schedule [longint];
  longint      drive_tag = TAG_BASE - 1;

  function automatic command_t slot(longint tag);
    if (schedule.exists(tag)) return schedule[tag];
    return '0;
  endfunction

  function automatic int value_at(longint n, bit quadrature);
    int  value;
    longint r;
    int  element;
    case (source)
      0: value = $urandom_range(1023) - 512;
      default: begin
        value = (noise > 0) ? int'($urandom_range(2 * noise)) - noise : 0;
        r = (n - origin) % plan_symbol;
        if (r < 0) r += plan_symbol;
        if (r % plan_spread == 0) begin
          element = code_elem[r/plan_spread];
          value += element * (quadrature ? amp_q : amp_i);
        end
        r = (n - origin - echo_delay) % plan_symbol;
        if (r < 0) r += plan_symbol;
        if (r % plan_spread == 0) begin
          element = code_elem[r/plan_spread];
          value += element * (quadrature ? echo_q : echo_i);
        end
      end
    endcase
    if (value > 511) value = 511;
    if (value < -512) value = -512;
    return value;
  endfunction

  // ==========================================================================
  // Trace row of the ending cycle, then inputs of the next one
  // ==========================================================================
  always @(posedge clk) begin
    command_t                      next;
    longint                        tag;
    logic signed [NVU_SMP_W-1:0]   lane_value;
    logic signed [NVU_CIR_W-1:0]   tap_i;
    logic signed [NVU_CIR_W-1:0]   tap_q;
    logic signed [NVU_CIR_W-1:0]   read_i;
    logic signed [NVU_CIR_W-1:0]   read_q;

    // A re-centre acts on the unit as a cancel does, so the model reads it as one
    if (fd != 0) begin
      $fwrite(fd, "%0d %0d %0d %0d", cycle, rst_n, rfe_valid, rfe_cyc);
      for (int k = 0; k < NVU_LANES; k++) begin
        lane_value = rfe_i[k*NVU_SMP_W+:NVU_SMP_W];
        $fwrite(fd, " %0d", lane_value);
      end
      for (int k = 0; k < NVU_LANES; k++) begin
        lane_value = rfe_q[k*NVU_SMP_W+:NVU_SMP_W];
        $fwrite(fd, " %0d", lane_value);
      end
      $fwrite(fd, " %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
              sfd_acc_start, sfd_acc_time, sfd_acc_freeze, sfd_acc_resume, sfd_confirm,
              sfd_cancel | sfd_restart, cfo_slip, cfo_slip_dir, cfo_slip_lane, seq_abort, fp_done,
              host_pub_en, host_cir_rd, host_cir_addr, cfg_prf, cfg_code_len, cfg_cir_shift);
      tap_i  = cir_dsp_i;
      tap_q  = cir_dsp_q;
      read_i = cir_host_rdata[NVU_CIR_W-1:0];
      read_q = cir_host_rdata[2*NVU_CIR_W-1:NVU_CIR_W];
      $fwrite(fd, " %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", cir_idle,
              cir_dsp_valid, cir_dsp_tap, tap_i, tap_q, cir_dsp_done, cir_dsp_buf,
              cir_acc_count, cir_skip_count, cir_sat, cir_pub_valid, cir_slip_defer,
              cir_host_ready, read_i, read_q);
    end
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYC) begin
      fail("watchdog");
      $fatal(1, "watchdog");
    end

    // samples and commands of the next cycle
    tag = drive_tag + 1;
    drive_tag <= tag;
    next = slot(tag);
    schedule.delete(tag);
    rfe_cyc <= NVU_CYC_W'(tag);
    rfe_valid <= valid_on;
    for (int k = 0; k < NVU_LANES; k++) begin
      rfe_i[k*NVU_SMP_W+:NVU_SMP_W] <= NVU_SMP_W'(value_at(8 * tag + k, 1'b0));
      rfe_q[k*NVU_SMP_W+:NVU_SMP_W] <= NVU_SMP_W'(value_at(8 * tag + k, 1'b1));
    end
    sfd_acc_start  <= next.start;
    sfd_acc_time   <= next.acc_time;
    sfd_acc_freeze <= next.freeze;
    sfd_acc_resume <= next.resume;
    sfd_confirm    <= next.confirm;
    sfd_cancel     <= next.cancel;
    sfd_restart    <= next.restart;
    cfo_slip       <= next.slip;
    cfo_slip_dir   <= next.slip_dir;
    cfo_slip_lane  <= next.slip_lane;
    seq_abort      <= next.abort_cmd;
    fp_done        <= next.fp_done;
    host_pub_en    <= next.pub_en;

    // host reads, sometimes while one is outstanding
    if (next.read) begin
      host_cir_rd   <= 1'b1;
      host_cir_addr <= next.read_addr;
    end else if (read_rate > 0 && $urandom_range(99) < read_rate) begin
      host_cir_rd   <= 1'b1;
      host_cir_addr <= NVU_TAP_W'($urandom_range(511));
    end else begin
      host_cir_rd   <= 1'b0;
      host_cir_addr <= NVU_TAP_W'($urandom);
    end
  end

  // ==========================================================================
  // Scheduling helpers
  // ==========================================================================
  // Tag of the cycle that has just ended; commands go at least two ahead.
  function automatic longint now_tag();
    return drive_tag;
  endfunction

  task automatic wait_tag(longint tag);
    while (drive_tag < tag) @(posedge clk);
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  function automatic void load_mode(int which);
    logic [255:0] words;
    int           length;
    mode          = which;
    cfg_prf       = which[0];
    cfg_code_len  = which[1];
    plan_spread   = which[0] ? 2 : 4;
    length        = which[1] ? 127 : 31;
    plan_symbol   = plan_spread * length;
    plan_period   = (plan_symbol % 8 == 0) ? plan_symbol : plan_symbol * 8 / ((plan_symbol % 4 == 0) ? 4 : 2);
    words         = '0;
    for (int i = 0; i < 128; i++) begin
      int element;
      element = 0;
      if (i > 0 && i < length) element = is_square(i, length) ? 1 : -1;
      code_elem[i] = element;
      words[2*i+:2] = (element == 1) ? 2'b01 : (element == -1) ? 2'b11 : 2'b00;
    end
    // bits past Lc carry noise, which the unit must ignore
    for (int i = length; i < 128; i++) words[2*i+:2] = 2'($urandom);
    host_code = words;
    $fwrite(fd, "code %0d %h\n", cycle, host_code);
  endfunction

  function automatic bit is_square(int value, int modulus);
    for (int x = 1; x < modulus; x++) if ((x * x) % modulus == value) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void at(longint tag, command_t command);
    command_t merged;
    if (tag <= drive_tag + 1) $fatal(1, "command scheduled for past tag %0d (now %0d)", tag, drive_tag);
    merged = slot(tag) | command;
    schedule[tag] = merged;
  endfunction

  // Start at sample time n0 = tag * 8 + lane
  task automatic start_at(longint start_tag, longint n0);
    command_t c;
    c = '0;
    c.start = 1'b1;
    c.acc_time = 33'(n0);
    at(start_tag, c);
    plan_n0 = n0;
    plan_offset = 0;
    origin = n0 + $urandom_range(3);
  endtask

  function automatic void pulse_at(longint tag, string what);
    command_t c;
    c = '0;
    case (what)
      "freeze":  c.freeze = 1'b1;
      "resume":  c.resume = 1'b1;
      "confirm": c.confirm = 1'b1;
      "cancel":  c.cancel = 1'b1;
      "restart": c.restart = 1'b1;
      "abort":   c.abort_cmd = 1'b1;
      "fp_done": c.fp_done = 1'b1;
      "publish": begin
        c.fp_done = 1'b1;
        c.pub_en  = 1'b1;
      end
      "start": begin
        c.start = 1'b1;
        c.acc_time = 33'(8 * tag + 3);
      end
      default: $fatal(1, "unknown command %s", what);
    endcase
    at(tag, c);
  endfunction

  // Sample time whose unslipped position is p in the planned accumulation
  function automatic longint sample_of(longint position);
    return plan_n0 + position - plan_offset;
  endfunction

  // Slip whose first sample has the unslipped position p
  function automatic void slip_at_position(longint position, bit direction);
    command_t c;
    longint   n;
    n = sample_of(position);
    c = '0;
    c.slip = 1'b1;
    c.slip_dir = direction;
    c.slip_lane = 3'(n % 8);
    at(n / 8, c);
    plan_offset += direction ? 1 : -1;
  endfunction

  function automatic void slip_at_lane(longint tag, int lane, bit direction, bit applied = 1'b1);
    command_t c;
    c = '0;
    c.slip = 1'b1;
    c.slip_dir = direction;
    c.slip_lane = 3'(lane);
    at(tag, c);
    if (applied) plan_offset += direction ? 1 : -1;
  endfunction

  // Tag of the cycle carrying the unslipped position p
  function automatic longint tag_of(longint position);
    return sample_of(position) / 8;
  endfunction

  // ==========================================================================
  // Frame building blocks
  // ==========================================================================
  // New accumulation a few cycles ahead, n0 on a random lane of its own cycle
  task automatic begin_frame(output longint first_tag);
    longint start_tag;
    start_tag = now_tag() + 3;
    first_tag = start_tag + 2;
    start_at(start_tag, 8 * first_tag + $urandom_range(7));
  endtask

  // Unslipped position of lane 0 of a tag, with the slips planned so far
  function automatic longint position_at(longint tag);
    return 8 * tag - plan_n0 + plan_offset;
  endfunction

  function automatic longint symbol_tag(longint k);
    return tag_of(k * plan_symbol);
  endfunction

  function automatic void read_at(longint tag, int address);
    command_t c;
    c = '0;
    c.read = 1'b1;
    c.read_addr = 9'(address);
    at(tag, c);
  endfunction

  // Wait for the despread and request restarts while taps are still coming
  task automatic despread_with_busy_starts(int busy_starts, output longint done_cycle);
    longint limit;
    longint last_request;
    limit = cycle + DONE_WAIT;
    last_request = 0;
    done_cycle = -1;
    while (cycle < limit) begin
      @(posedge clk);
      if (cir_dsp_done) begin
        done_cycle = cycle;
        return;
      end
      if (busy_starts > 0 && cir_dsp_valid && int'(cir_dsp_tap) < plan_symbol - 24 &&
          cycle - last_request > 40) begin
        pulse_at(now_tag() + 2, "start");
        busy_starts--;
        last_request = cycle;
      end
    end
    fail("no cir_dsp_done");
  endtask

  task automatic finish_frame(string how);
    longint tag;
    tag = now_tag() + 2 + $urandom_range(12);
    case (how)
      "publish": pulse_at(tag, "publish");
      "no_pub":  pulse_at(tag, "fp_done");
      default: ;
    endcase
    wait_tag(tag + 2);
  endtask

  task automatic confirm_and_despread(longint tag, int busy_starts, string how);
    longint done_cycle;
    pulse_at(tag, "confirm");
    wait_tag(tag);
    despread_with_busy_starts(busy_starts, done_cycle);
    finish_frame(how);
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  // Every slip lane and direction, wrap, false preamble end, busy restarts
  task automatic test_mixed();
    longint first;
    longint tag;
    longint k;
    longint done_cycle;
    int     order_repeat [8];
    int     order_skip   [8];

    require = {"slip_repeat_lane0 slip_repeat_lane1 slip_repeat_lane2 slip_repeat_lane3 ",
               "slip_repeat_lane4 slip_repeat_lane5 slip_repeat_lane6 slip_repeat_lane7 ",
               "slip_skip_lane0 slip_skip_lane1 slip_skip_lane2 slip_skip_lane3 ",
               "slip_skip_lane4 slip_skip_lane5 slip_skip_lane6 slip_skip_lane7 ",
               "slip_at_wrap slip_before_freeze freeze_resume start_during_despread ",
               "host_read_during_despread publish fp_done_without_pub_en fp_done_ignored ",
               "slip_lane0_repeat_first_pass"};
    if (plan_symbol > 200) require = {require, " done_bound"};
    cfg_cir_shift = 4'(plan_symbol > 200 ? 6 : 4);
    read_rate = 12;

    // frame 1: code-structured samples and every kind of slip
    source = 1;
    valid_on = 1'b1;
    begin_frame(first);
    pulse_at(first - 1, "fp_done");
    slip_at_lane(first + 1, 0, NVU_SLIP_REPEAT);
    tag = first + 1;
    foreach (order_repeat[i]) begin
      order_repeat[i] = i;
      order_skip[i] = i;
    end
    order_repeat.shuffle();
    order_skip.shuffle();
    for (int i = 0; i < 8; i++) begin
      tag += SLIP_GAP + $urandom_range(20);
      slip_at_lane(tag, order_repeat[i], NVU_SLIP_REPEAT);
      tag += SLIP_GAP + $urandom_range(20);
      slip_at_lane(tag, order_skip[i], NVU_SLIP_SKIP);
    end

    // on a superperiod wrap
    k = position_at(tag + SLIP_GAP) / plan_period + 1;
    slip_at_position(k * plan_period, 1'($urandom_range(1)));
    tag = tag_of(k * plan_period);

    // false preamble end, resumed two symbols later
    k = position_at(tag + 8) / plan_symbol + 2;
    pulse_at(symbol_tag(k) - 2, "freeze");
    pulse_at(tag_of(k * plan_symbol + plan_symbol + 10), "resume");

    // six positions before the real freeze
    k = position_at(tag + SLIP_GAP) / plan_symbol + 1;
    if (k < position_at(tag) / plan_symbol + 6) k = position_at(tag) / plan_symbol + 6;
    slip_at_position(k * plan_symbol - 6, 1'($urandom_range(1)));
    pulse_at(tag_of(k * plan_symbol - 6), "freeze");
    k = k + 1;
    confirm_and_despread(tag_of(k * plan_symbol + 20), 3, "publish");

    // frame 2: random samples, mode inputs changed while accumulating,
    // confirmed mid-symbol, fp_done without publish
    source = 0;
    begin_frame(first);
    slip_at_lane(first + 40, $urandom_range(7), 1'($urandom_range(1)));
    slip_at_lane(first + 40 + SLIP_GAP, $urandom_range(7), 1'($urandom_range(1)));
    tag = first + 2 * SLIP_GAP + 60 + $urandom_range(8);
    wait_tag(first + 4);
    cfg_prf = ~cfg_prf;
    cfg_code_len = ~cfg_code_len;
    wait_tag(first + SLIP_GAP);
    cfg_prf = mode[0];
    cfg_code_len = mode[1];
    confirm_and_despread(tag, 1, "no_pub");

    // frame 3: short frame published into the same working buffer
    source = 1;
    begin_frame(first);
    k = plan_period / plan_symbol + 6;
    pulse_at(symbol_tag(k) - 1, "freeze");
    confirm_and_despread(symbol_tag(k + 1) + 2, 0, "publish");
    wait_cycles(30);
  endtask

  // One first-pass slip per accumulation, including the lane-0 REPEAT hazard
  task automatic test_hazard();
    longint first;
    int     lane [5] = '{0, 0, 7, 1, 7};
    bit     dir  [5] = '{NVU_SLIP_REPEAT, NVU_SLIP_SKIP, NVU_SLIP_REPEAT, NVU_SLIP_SKIP,
                         NVU_SLIP_SKIP};

    require = {"slip_lane0_repeat_first_pass slip_repeat_lane0 slip_skip_lane0 ",
               "slip_repeat_lane7 slip_skip_lane1 slip_skip_lane7 publish"};
    cfg_cir_shift = 4'(plan_symbol > 200 ? 3 : 1);
    read_rate = 8;
    source = 0;
    valid_on = 1'b1;
    for (int i = 0; i < 5; i++) begin
      begin_frame(first);
      slip_at_lane(first + 1, lane[i], dir[i]);
      slip_at_lane(first + 1 + SLIP_GAP, 0, NVU_SLIP_REPEAT);
      confirm_and_despread(first + SLIP_GAP + 40 + $urandom_range(8), 0, "publish");
    end
  endtask

  // Slips closer than the minimum spacing are deferred, then dropped
  task automatic test_defer();
    longint first;
    require = "slip_deferred_or_dropped publish";
    cfg_cir_shift = 4'(plan_symbol > 200 ? 6 : 4);
    read_rate = 5;
    source = 1;
    valid_on = 1'b1;
    begin_frame(first);
    slip_at_lane(first + 10, 3, NVU_SLIP_SKIP);
    slip_at_lane(first + 110, 6, NVU_SLIP_REPEAT, 1'b0);
    slip_at_lane(first + 160, 2, NVU_SLIP_SKIP, 1'b0);
    slip_at_lane(first + 10 + 2 * SLIP_GAP + 30, 0, NVU_SLIP_SKIP);
    slip_at_lane(first + 10 + 2 * SLIP_GAP + 100, 5, NVU_SLIP_REPEAT, 1'b0);
    confirm_and_despread(first + 4 * SLIP_GAP, 0, "publish");
  endtask

  // Full-scale input with shift 0 saturates, the next start clears the flag
  task automatic test_sat();
    longint first;
    require = "saturation publish";
    read_rate = 5;
    valid_on = 1'b1;
    source = 2;
    amp_i = 511;
    amp_q = -511;
    echo_i = 0;
    echo_q = 0;
    noise = 0;
    cfg_cir_shift = 4'd0;
    begin_frame(first);
    confirm_and_despread(first + (150 * plan_symbol) / 8, 0, "publish");

    source = 1;
    amp_i = 90;
    amp_q = -40;
    noise = 60;
    cfg_cir_shift = 4'd6;
    begin_frame(first);
    confirm_and_despread(first + (20 * plan_symbol) / 8, 0, "publish");
  endtask

  // Abort and cancel in every state, then a clean frame
  task automatic test_abort();
    longint first;
    longint tag;
    require = "abort_idle abort_acc abort_dsp cancel publish fp_done_ignored";
    cfg_cir_shift = 4'd4;
    read_rate = 10;
    source = 1;
    valid_on = 1'b1;

    // abort while idle, with a start in the same cycle that must be ignored
    tag = now_tag() + 3;
    pulse_at(tag, "abort");
    pulse_at(tag, "start");
    wait_tag(tag + 3);

    // abort while accumulating, restart as soon as idle
    begin_frame(first);
    tag = first + 90 + $urandom_range(20);
    pulse_at(tag, "abort");
    start_at(tag + 1, 8 * (tag + 3) + $urandom_range(7));
    first = tag + 3;

    // cancel that one, restart as soon as idle
    tag = first + 120 + $urandom_range(20);
    pulse_at(tag, "cancel");
    start_at(tag + 2, 8 * (tag + 4) + $urandom_range(7));
    first = tag + 4;

    // abort in the middle of the despread
    tag = first + 300;
    pulse_at(tag, "confirm");
    wait_tag(tag);
    while (!(cir_dsp_valid && int'(cir_dsp_tap) > 20)) begin
      @(posedge clk);
      if (cycle > WATCHDOG_CYC) return;
    end
    tag = now_tag() + 2;
    pulse_at(tag, "abort");
    pulse_at(tag + 4, "publish");
    wait_tag(tag + 8);

    // clean frame
    begin_frame(first);
    confirm_and_despread(first + 200, 0, "publish");
  endtask

  // Re-centre in every accumulation state, each followed by a new start,
  // and a re-centre during the despread, which is ignored
  task automatic test_restart();
    longint first;
    longint tag;
    require = "cancel publish";
    cfg_cir_shift = 4'(plan_symbol > 200 ? 6 : 4);
    read_rate = 10;
    source = 1;
    valid_on = 1'b1;

    // in the cycle of the start, which is dropped
    tag = now_tag() + 3;
    start_at(tag, 8 * (tag + 2) + $urandom_range(7));
    pulse_at(tag, "restart");
    wait_tag(tag + 3);

    // while waiting for the first sample
    tag = now_tag() + 3;
    start_at(tag, 8 * (tag + 40) + $urandom_range(7));
    pulse_at(tag + 10, "restart");
    wait_tag(tag + 14);

    // just after a skipping slip, with a sample parked
    begin_frame(first);
    tag = first + 60 + $urandom_range(10);
    slip_at_lane(tag, $urandom_range(7), NVU_SLIP_SKIP);
    pulse_at(tag + 1, "restart");
    wait_tag(tag + 3);

    // while frozen, then a new start eight cycles on
    begin_frame(first);
    slip_at_lane(first + 30, $urandom_range(7), NVU_SLIP_REPEAT);
    tag = symbol_tag(position_at(first + 40) / plan_symbol + 2);
    pulse_at(tag - 2, "freeze");
    pulse_at(tag + 5 + $urandom_range(4), "restart");
    wait_tag(tag + 12);
    start_at(now_tag() + 8, 8 * (now_tag() + 10) + $urandom_range(7));
    first = now_tag() + 10;
    slip_at_lane(first + 20, $urandom_range(7), 1'($urandom_range(1)));
    tag = first + 20 + SLIP_GAP + 40;

    // the clean frame, with a re-centre in the middle of its despread
    pulse_at(tag, "confirm");
    wait_tag(tag);
    while (!(cir_dsp_valid && int'(cir_dsp_tap) > 10)) begin
      @(posedge clk);
      if (cycle > WATCHDOG_CYC) return;
    end
    pulse_at(now_tag() + 2, "restart");
    begin
      longint done_cycle;
      despread_with_busy_starts(0, done_cycle);
    end
    finish_frame("publish");
    wait_cycles(30);
  endtask

  // Reset in the middle of a despread, read in the first cycle after it
  task automatic test_reset();
    longint first;
    longint tag;
    require = "reset read_after_reset host_read_unpublished publish";
    cfg_cir_shift = 4'd5;
    read_rate = 10;
    source = 1;
    valid_on = 1'b1;

    begin_frame(first);
    confirm_and_despread(first + 160, 0, "publish");

    begin_frame(first);
    tag = first + 180;
    pulse_at(tag, "confirm");
    wait_tag(tag);
    while (!(cir_dsp_valid && int'(cir_dsp_tap) > 40)) begin
      @(posedge clk);
      if (cycle > WATCHDOG_CYC) return;
    end
    read_rate = 0;
    wait_cycles(6);
    tag = now_tag() + 1;
    read_at(tag + 3, $urandom_range(60));
    rst_n <= 1'b0;
    wait_tag(tag + 2);
    rst_n <= 1'b1;
    wait_tag(tag + 8);
    read_rate = 10;

    begin_frame(first);
    confirm_and_despread(first + 200, 0, "publish");
    wait_cycles(30);
  endtask

  // First sample in the past, inside the start cycle, and far ahead
  task automatic test_late();
    longint start_tag;
    longint first;
    require = "publish";
    cfg_cir_shift = 4'd4;
    read_rate = 10;
    source = 0;
    valid_on = 1'b1;

    start_tag = now_tag() + 3;
    start_at(start_tag, 8 * (start_tag - 5) + 2);
    plan_n0 = 8 * start_tag;
    confirm_and_despread(start_tag + 150, 0, "publish");

    start_tag = now_tag() + 3;
    start_at(start_tag, 8 * start_tag + 5);
    confirm_and_despread(start_tag + 150, 0, "publish");

    start_tag = now_tag() + 3;
    first = start_tag + 300;
    start_at(start_tag, 8 * first + 6);
    slip_at_lane(first + 20, 4, NVU_SLIP_SKIP);
    confirm_and_despread(first + 150, 0, "publish");
  endtask

  task automatic run_test();
    case (test_name)
      "cir_mixed":  test_mixed();
      "cir_hazard": test_hazard();
      "cir_defer":  test_defer();
      "cir_sat":    test_sat();
      "cir_abort":  test_abort();
      "cir_reset":  test_reset();
      "cir_late":   test_late();
      "cir_restart": test_restart();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "cir_mixed";
    if (!$value$plusargs("outdir=%s", out_dir)) out_dir = ".";
    if (!$value$plusargs("mode=%d", mode)) mode = 0;
    if (!$value$plusargs("verilator+seed+%d", seed_value)) seed_value = 0;
    fd = $fopen({out_dir, "/cir_trace.txt"}, "w");
    if (fd == 0) $fatal(1, "cannot open %s/cir_trace.txt", out_dir);
    load_mode(mode);
    $fwrite(fd, "#test %s_n%0d\n#seed %0d\n", test_name, plan_symbol, seed_value);

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    run_test();
    repeat (40) @(posedge clk);

    $fwrite(fd, "#require %s\n#end\n", require);
    $fclose(fd);
    fd = 0;
    if (failures == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
