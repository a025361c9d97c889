// ============================================================================
// nvu_tb_host.sv : top-level bench for results, buffers and windows
// ============================================================================

`timescale 1ns / 1ps

module nvu_tb_host;

  `include "nvu_params.vh"
  `include "nvu_regs.vh"

  // ==========================================================================
  // Clock, reset and ports
  // ==========================================================================
  localparam realtime CLK_HALF = 8.0;

  logic         clk;
  logic         rst_n;

  logic [ 15:0] paddr;
  logic         psel;
  logic         penable;
  logic         pwrite;
  logic [ 31:0] pwdata;
  logic [  3:0] pstrb;
  logic [  2:0] pprot;
  logic [ 31:0] prdata;
  logic         pready;
  logic         pslverr;
  logic         irq;
  logic [127:0] adc_i;
  logic [127:0] adc_q;
  logic [  9:0] afe_gain;
  logic         afe_rx_en;
  logic         afe_tx_en;
  logic [ 15:0] tx_pulse;

  // Drop rst_n after time zero so the asynchronous reset sees an edge
  // whatever the random initial state of the flops.
  initial begin
    clk   = 1'b0;
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
  end

  always #(CLK_HALF) clk = ~clk;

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

  // ==========================================================================
  // Run context
  // ==========================================================================
  string           test_name;
  string           seed_name;
  int              error_count = 0;
  int              check_count = 0;
  longint unsigned watchdog_limit = 400_000;

  function automatic void fail(string what, string expected, string seen);
    error_count++;
    if (error_count <= 40)
      $display(
          "TEST FAILED: %s, seed %s, cycle %0d, %s, expected %s, seen %s",
          test_name,
          seed_name,
          host.cycle,
          what,
          expected,
          seen
      );
  endfunction

  function automatic void check_eq(string what, logic [63:0] expected, logic [63:0] seen);
    check_count++;
    if (seen !== expected) fail(what, $sformatf("0x%0h", expected), $sformatf("0x%0h", seen));
  endfunction

  function automatic void check_true(string what, bit condition, string detail);
    check_count++;
    if (!condition) fail(what, "true", detail);
  endfunction

  always @(posedge clk) begin
    if (host.cycle > watchdog_limit) begin
      $display("TEST FAILED: watchdog, test %s, seed %s, cycle %0d", test_name, seed_name,
               host.cycle);
      $fatal(1, "watchdog");
    end
  end

  // ==========================================================================
  // ADC noise
  // ==========================================================================
  // A xorshift generator seeded once from $urandom gives two bits of noise
  // per sample (-2 to +1), which is far cheaper than 32 $urandom calls a cycle.
  logic [63:0] noise_state;

  initial noise_state = {$urandom, $urandom} | 64'h1;

  always @(negedge clk) begin
    logic [63:0] word;
    for (int half = 0; half < 2; half++) begin
      word        = noise_state;
      word        = word ^ (word << 13);
      word        = word ^ (word >> 7);
      word        = word ^ (word << 17);
      noise_state = word;
      for (int lane = 0; lane < 16; lane++) begin
        if (half == 0) adc_i[lane*8+:8] = {{6{word[2*lane+1]}}, word[2*lane+:2]};
        else adc_q[lane*8+:8] = {{6{word[2*lane+33]}}, word[2*lane+32+:2]};
      end
    end
  end

  // ==========================================================================
  // Port monitor
  // ==========================================================================
  // Cycles are host.cycle values, the rising-edge count that the APB host
  // also reports for its completing cycles.
  logic            prev_tx_en = 1'b0;
  logic            prev_rx_en = 1'b0;
  longint unsigned tx_first = 0;
  longint unsigned tx_last = 0;
  longint unsigned rx_first = 0;
  longint unsigned rx_last = 0;

  always @(negedge clk) begin
    if (afe_tx_en === 1'b1 && prev_tx_en !== 1'b1) tx_first = host.cycle;
    if (afe_tx_en !== 1'b1 && prev_tx_en === 1'b1) tx_last = host.cycle - 1;
    if (afe_rx_en === 1'b1 && prev_rx_en !== 1'b1) rx_first = host.cycle;
    if (afe_rx_en !== 1'b1 && prev_rx_en === 1'b1) rx_last = host.cycle - 1;
    prev_tx_en = afe_tx_en;
    prev_rx_en = afe_rx_en;
  end

  // ==========================================================================
  // Interrupt line assertions
  // ==========================================================================
  wire apb_done = psel && penable && pready;
  wire irq_en_write = apb_done && pwrite && !pslverr && pstrb == 4'hF && paddr == NVU_REG_IRQ_EN;
  wire irq_pend_read = apb_done && !pwrite && !pslverr && paddr == NVU_REG_IRQ_PEND;

  logic [NVU_EVT_W-1:0] irq_en_model;
  logic [NVU_EVT_W-1:0] irq_en_prev;
  logic irq_prev;
  int irq_samples = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) irq_en_model <= '0;
    else if (irq_en_write) irq_en_model <= pwdata[NVU_EVT_W-1:0];
  end

  always @(posedge clk) begin
    irq_prev    <= irq;
    irq_en_prev <= irq_en_model;
  end

  always @(posedge clk) if (irq_pend_read) irq_samples <= irq_samples + 1;

  // A register read returns the value of its setup phase, so irq is compared
  // one cycle back together with the enables of that cycle.
  a_irq_pend :
  assert property (@(posedge clk) disable iff (!rst_n)
      irq_pend_read |-> irq_prev == |(prdata[NVU_EVT_W-1:0] & irq_en_prev))
  else
    fail("irq against IRQ_PEND & IRQ_EN", "OR of the read value and the enables", $sformatf(
         "irq %b pend %h en %h", irq_prev, prdata, irq_en_prev));

  a_irq_masked :
  assert property (@(posedge clk) disable iff (!rst_n) irq_en_model == '0 |-> irq == 1'b0)
  else fail("irq with every enable clear", "0", $sformatf("%b", irq));

  // ==========================================================================
  // APB access helpers
  // ==========================================================================
  typedef enum {
    RANGE_REG,
    RANGE_BUF,
    RANGE_CIR,
    RANGE_OTHER
  } range_t;

  function automatic range_t range_of(logic [15:0] addr);
    if (addr < 16'h0200) return RANGE_REG;
    if (addr >= NVU_WIN_TX_BUF && addr < NVU_WIN_RX_BUF + NVU_WIN_BUF_BYTES) return RANGE_BUF;
    if (addr >= NVU_WIN_CIR0 && addr < NVU_WIN_CIR1 + NVU_WIN_CIR_BYTES) return RANGE_CIR;
    return RANGE_OTHER;
  endfunction

  function automatic void check_waits(logic [15:0] addr, bit write);
    int unsigned waits = host.last_waits;
    range_t range = range_of(addr);
    string what = $sformatf("wait states of %s at 0x%04h", string'(write ? "write" : "read"), addr);
    case (range)
      RANGE_REG: check_eq(what, 0, waits);
      RANGE_BUF: check_eq(what, 1, waits);
      RANGE_CIR: check_true(what, waits >= 1 && waits <= NVU_CIR_WAIT_MAX, $sformatf("%0d", waits));
      default: ;
    endcase
  endfunction

  task automatic apb_wr(input logic [15:0] addr, input logic [31:0] data, input bit expect_err = 0,
                        input logic [3:0] strb = 4'hF);
    logic err;
    host.apb_write(addr, data, strb, err);
    check_eq($sformatf("pslverr of write 0x%08h to 0x%04h", data, addr), expect_err, err);
    check_waits(addr, 1'b1);
  endtask

  task automatic apb_rd(input logic [15:0] addr, output logic [31:0] data,
                        input bit expect_err = 0);
    logic err;
    host.apb_read(addr, data, err);
    check_eq($sformatf("pslverr of read at 0x%04h", addr), expect_err, err);
    check_waits(addr, 1'b0);
  endtask

  task automatic apb_expect(input logic [15:0] addr, input logic [31:0] expected, string what);
    logic [31:0] data;
    apb_rd(addr, data);
    check_eq(what, expected, data);
  endtask

  // Moves to the drive point of cycle `cycle` so that a transfer called
  // there has its setup phase in that cycle.
  task automatic to_cycle(longint unsigned cycle);
    if (host.cycle >= cycle) fail("schedule", $sformatf("cycle %0d ahead", cycle), "passed");
    while (host.cycle < cycle) begin
      @(posedge clk);
      #1;
    end
  endtask

  task automatic idle_cycles(int count);
    repeat (count) @(posedge clk);
    #1;
  endtask

  // The statistics of an operation are taken four cycles after it ends, so
  // the wait runs on past the first idle STATUS read until they are in.
  localparam int STATS_DELAY = 4;

  task automatic wait_idle(int limit, string what);
    logic [31:0] status;
    int polls = 0;
    do begin
      idle_cycles(8);
      apb_rd(NVU_REG_STATUS, status);
      polls++;
    end while (status[NVU_STATUS_BUSY] && polls < limit);
    check_true({what, " returns to idle"}, !status[NVU_STATUS_BUSY], $sformatf(
               "STATUS 0x%08h after %0d polls", status, polls));
    idle_cycles(STATS_DELAY);
  endtask

  // ==========================================================================
  // Time reference
  // ==========================================================================
  // One SYS_TIME read ties host cycles to system time. Every later time is
  // derived from it by the fixed advance of 1,024 units per cycle.
  longint unsigned        time_ref_cycle;
  logic            [39:0] time_ref;

  task automatic calibrate_time();
    logic [31:0] low;
    logic [31:0] high;
    apb_rd(NVU_REG_SYS_TIME_LO, low);
    time_ref_cycle = host.done_cycle - 1;
    apb_rd(NVU_REG_SYS_TIME_HI, high);
    time_ref = {high[7:0], low};
  endtask

  function automatic logic [39:0] time_at(longint unsigned cycle);
    return time_ref + 40'((cycle - time_ref_cycle) * 1024);
  endfunction

  // ==========================================================================
  // Result set model
  // ==========================================================================
  // The expected contents of RES_FRAME, TX_TS, FRAME_CNT and DROP_CNT follow
  // the open, hold and end rules of the results section. Every test starts
  // from reset, so the model starts from the reset values.
  logic [15:0] model_number = 0;
  logic [31:0] model_frame = 0;
  logic [39:0] model_tx_ts = 0;
  logic [31:0] model_frames = 0;
  logic [15:0] model_drops = 0;
  bit          model_owner = 0;
  bit          model_dropped_event = 0;

  function automatic void model_open(bit is_tx, bit failed, logic [39:0] tx_ts, bit hold);
    if (hold) begin
      model_drops++;
      model_dropped_event = 1;
      model_owner = 0;
      return;
    end
    model_number++;
    model_owner = 1;
    model_frame = 32'(model_number);
    model_frame[NVU_RES_IS_TX] = is_tx;
    model_frame[NVU_RES_FAILED] = failed;
    if (is_tx) begin
      model_frame[NVU_RES_TS_VALID] = 1'b1;
      model_tx_ts = tx_ts;
    end
  endfunction

  function automatic void model_end(bit failed);
    model_frames++;
    if (model_owner) begin
      model_frame[NVU_RES_STATS_VALID] = 1'b1;
      if (failed) model_frame[NVU_RES_FAILED] = 1'b1;
    end
  endfunction

  task automatic check_results(string tag);
    logic [31:0] low;
    logic [31:0] high;
    logic [31:0] pend;
    apb_expect(NVU_REG_RES_FRAME, model_frame, {tag, ": RES_FRAME"});
    apb_rd(NVU_REG_TX_TS_LO, low);
    apb_rd(NVU_REG_TX_TS_HI, high);
    check_eq({tag, ": TX_TS"}, model_tx_ts, {high[7:0], low});
    check_eq({tag, ": TX_TS_HI upper bits"}, 0, high[31:8]);
    apb_expect(NVU_REG_FRAME_CNT, model_frames, {tag, ": FRAME_CNT"});
    apb_expect(NVU_REG_DROP_CNT, 32'(model_drops), {tag, ": DROP_CNT"});
    apb_rd(NVU_REG_IRQ_PEND, pend);
    check_eq({tag, ": DROPPED event"}, model_dropped_event, pend[NVU_EVT_DROPPED]);
  endtask

  // Every result register other than the two counters
  task automatic snapshot_results(output logic [31:0] values[26]);
    for (int index = 0; index < 26; index++)
      apb_rd(NVU_REG_RES_FRAME + 16'(4 * index), values[index]);
  endtask

  task automatic compare_snapshot(input logic [31:0] saved[26], string tag);
    logic [31:0] after[26];
    snapshot_results(after);
    for (int index = 0; index < 26; index++) begin
      logic [15:0] addr = NVU_REG_RES_FRAME + 16'(4 * index);
      if (addr == NVU_REG_FRAME_CNT || addr == NVU_REG_DROP_CNT) continue;
      check_eq($sformatf("%s: result 0x%04h unchanged", tag, addr), saved[index], after[index]);
    end
  endtask

  // ==========================================================================
  // Frame setup
  // ==========================================================================
  // The short frame is 124.8 MHz PRF with the 31-element code (N = 62),
  // 32 preamble symbols and an 8-symbol SFD, no STS and no payload, so the
  // RMARKER is 40 x 62 = 2,480 samples (310 cycles) after the first sample.
  localparam logic [31:0] CODE31_0 = 32'hDFD575D4;
  localparam logic [31:0] CODE31_1 = 32'h3DF7FD5D;
  localparam int SHORT_PSR = 32;
  localparam int SHORT_SFD = 8;
  localparam int SHORT_N = 62;
  localparam int SHORT_MODE = 1 << NVU_MODE_PRF;

  logic [15:0] tx_ant_delay;

  function automatic logic [39:0] shr_span(int psr, int sfd, int symbol);
    return 40'(128 * (psr + sfd) * symbol);
  endfunction

  task automatic load_code();
    apb_wr(NVU_REG_CODE0, CODE31_0);
    apb_wr(NVU_REG_CODE0 + 4, CODE31_1);
    apb_wr(NVU_REG_SFD_TABLE, 32'h0000_3333);
  endtask

  task automatic setup_short_tx(logic [15:0] delay);
    tx_ant_delay = delay;
    apb_wr(NVU_REG_MODE, SHORT_MODE);
    apb_wr(NVU_REG_PSR, SHORT_PSR);
    apb_wr(NVU_REG_ANT_DLY, {16'h0, delay});
    apb_wr(NVU_REG_CTRL, 32'(1 << NVU_CTRL_COMMIT));
  endtask

  // Starts an immediate TX and returns the completing cycle of the write and
  // the expected TX timestamp.
  longint unsigned write_cycle_of_last_tx;

  task automatic start_tx(output longint unsigned write_cycle, output logic [39:0] tx_ts);
    apb_wr(NVU_REG_CTRL, 32'(1 << NVU_CTRL_TX_START));
    write_cycle = host.done_cycle;
    write_cycle_of_last_tx = write_cycle;
    tx_ts = time_at(write_cycle + NVU_TX_IMM_CYC) + shr_span(SHORT_PSR, SHORT_SFD, SHORT_N) +
        40'(tx_ant_delay);
  endtask

  task automatic check_tx_span(longint unsigned write_cycle, string tag);
    check_eq({tag, ": first afe_tx_en cycle after the write"}, NVU_TX_IMM_CYC,
             tx_first - write_cycle);
    check_eq({tag, ": afe_tx_en cycles"}, (SHORT_PSR + SHORT_SFD) * SHORT_N / NVU_LANES,
             tx_last - tx_first + 1);
  endtask

  // ==========================================================================
  // Test: numbered result set under hold
  // ==========================================================================
  task automatic test_result_set();
    longint unsigned write_cycle;
    logic [39:0] tx_ts;
    logic [31:0] data;
    logic [31:0] saved[26];

    calibrate_time();
    check_results("after reset");
    load_code();
    setup_short_tx(16'($urandom));

    // first frame, hold set once its set has opened
    start_tx(write_cycle, tx_ts);
    to_cycle(write_cycle + NVU_TX_IMM_CYC + 24);
    model_open(1, 0, tx_ts, 0);
    apb_wr(NVU_REG_HOLD, 32'h1);
    apb_expect(NVU_REG_HOLD, 32'h1, "HOLD read back");
    apb_expect(NVU_REG_STATUS,
               32'(1 << NVU_STATUS_HELD) | 32'(1 << NVU_STATUS_BUSY) | 32'(NVU_PH_TX_SHR),
               "first TX: STATUS with hold in TX_SHR");
    apb_expect(NVU_REG_RES_FRAME, model_frame, "first TX: RES_FRAME while sending");
    wait_idle(100, "first TX");
    check_tx_span(write_cycle, "first TX");
    model_end(0);
    check_results("first TX ended under hold");

    // second frame under hold
    snapshot_results(saved);
    setup_short_tx(16'($urandom));
    start_tx(write_cycle, tx_ts);
    model_open(1, 0, tx_ts, 1);
    wait_idle(100, "second TX");
    check_tx_span(write_cycle, "second TX");
    model_end(0);
    check_results("second TX dropped");
    compare_snapshot(saved, "second TX dropped");

    // third frame after the hold is cleared
    apb_wr(NVU_REG_HOLD, 32'h0);
    apb_expect(NVU_REG_STATUS, 32'h0, "STATUS after hold cleared");
    apb_wr(NVU_REG_IRQ_PEND, 32'(1 << NVU_EVT_DROPPED));
    model_dropped_event = 0;
    setup_short_tx(16'($urandom));
    start_tx(write_cycle, tx_ts);
    model_open(1, 0, tx_ts, 0);
    wait_idle(100, "third TX");
    check_tx_span(write_cycle, "third TX");
    model_end(0);
    check_results("third TX");
    apb_rd(NVU_REG_RES_FRAME, data);
    check_eq("third TX: valid flags",
             (1 << NVU_RES_IS_TX) | (1 << NVU_RES_TS_VALID) | (1 << NVU_RES_STATS_VALID),
             data & 32'hFFFF_0000);

    // result registers refuse writes
    snapshot_results(saved);
    for (int index = 0; index < 26; index++)
      apb_wr(NVU_REG_RES_FRAME + 16'(4 * index), $urandom, 1);
    compare_snapshot(saved, "writes to result registers");
    check_results("writes to result registers");
  endtask

  // ==========================================================================
  // Test: HOLD write around the opening cycle
  // ==========================================================================
  task automatic test_hold_sweep();
    longint unsigned write_cycle;
    longint unsigned hold_cycle;
    logic [39:0] tx_ts;
    logic [31:0] data;

    host.idle_max = 0;
    calibrate_time();
    load_code();
    setup_short_tx(16'($urandom));

    for (longint offset = -4; offset <= 3; offset++) begin
      string tag = $sformatf("HOLD write at F offset %0d", offset);
      bit held;

      start_tx(write_cycle, tx_ts);
      to_cycle(write_cycle + NVU_TX_IMM_CYC + offset - 1);
      apb_wr(NVU_REG_HOLD, 32'h1);
      hold_cycle = host.done_cycle;
      check_eq({tag, ": completing cycle"}, write_cycle + NVU_TX_IMM_CYC + offset, hold_cycle);
      apb_rd(NVU_REG_STATUS, data);
      check_eq("STATUS read right after the HOLD write", hold_cycle + 2, host.done_cycle);
      check_eq("HELD in the cycle after a HOLD write", 1, data[NVU_STATUS_HELD]);
      wait_idle(100, tag);
      check_tx_span(write_cycle, tag);

      // The open in cycle F sees HOLD as it stood before that cycle.
      held = hold_cycle < tx_first;
      $display("%s: write in cycle %0d, first sample in %0d, %s", tag, hold_cycle, tx_first,
               string'(held ? "dropped" : "opened"));
      model_open(1, 0, tx_ts, held);
      model_end(0);
      check_results(tag);

      apb_wr(NVU_REG_HOLD, 32'h0);
      hold_cycle = host.done_cycle;
      apb_rd(NVU_REG_STATUS, data);
      check_eq("STATUS read right after the HOLD clear", hold_cycle + 2, host.done_cycle);
      check_eq("HELD in the cycle after a HOLD clear", 0, data[NVU_STATUS_HELD]);
      apb_wr(NVU_REG_IRQ_PEND, 32'h3FFFF);
      model_dropped_event = 0;
    end
  endtask

  // ==========================================================================
  // Test: STATS_VALID at the end of a TX
  // ==========================================================================
  // The TX ends in the cycle after its last sample (D + 1), when BUSY clears
  // and TX_DONE is raised. The statistics are taken STATS_DELAY cycles later,
  // so STATS_VALID must read set from D + 2 + STATS_DELAY on. One RES_FRAME
  // read per frame is swept over the cycles around that point.
  task automatic test_stats_timing();
    longint unsigned write_cycle;
    longint unsigned end_offset;
    logic [39:0] tx_ts;
    logic [31:0] data;

    host.idle_max = 0;
    calibrate_time();
    load_code();
    setup_short_tx(16'($urandom));

    start_tx(write_cycle, tx_ts);
    model_open(1, 0, tx_ts, 0);
    idle_cycles(400);
    model_end(0);
    check_results("TX without accesses at its end");
    end_offset = tx_last - write_cycle;

    for (longint offset = -2; offset <= 40; offset += (offset < 8) ? 1 : 8) begin
      string tag = $sformatf("RES_FRAME read set up %0d cycles after the last sample", offset);
      start_tx(write_cycle, tx_ts);
      model_open(1, 0, tx_ts, 0);
      to_cycle(write_cycle + end_offset + offset);
      apb_rd(NVU_REG_RES_FRAME, data);
      $display("%s: STATS_VALID %0d", tag, data[NVU_RES_STATS_VALID]);
      check_eq({tag, ": STATS_VALID"}, offset >= 2 + STATS_DELAY, data[NVU_RES_STATS_VALID]);
      check_eq({tag, ": TS_VALID"}, 1, data[NVU_RES_TS_VALID]);
      idle_cycles(100);
      model_end(0);
      check_results(tag);
    end
  endtask

  // ==========================================================================
  // Event location
  // ==========================================================================
  // Back-to-back IRQ_PEND reads sample every second cycle, and a second run
  // one cycle later covers the others. The first cycle in which the bit
  // reads set is V, so the event set it at the end of V - 1.
  task automatic pend_watch(int bit_index, longint unsigned start, longint unsigned stop,
                            output longint unsigned seen);
    logic [31:0] data;
    seen = 0;
    to_cycle(start);
    while (host.cycle < stop) begin
      apb_rd(NVU_REG_IRQ_PEND, data);
      if (data[bit_index] && seen == 0) seen = host.done_cycle - 1;
    end
  endtask

  // ==========================================================================
  // Test: reception failures
  // ==========================================================================
  localparam int RX_PTO = 600;

  task automatic start_rx(output longint unsigned write_cycle);
    apb_wr(NVU_REG_CTRL, 32'(1 << NVU_CTRL_RX_START));
    write_cycle = host.done_cycle;
  endtask

  task automatic check_rx_events(string tag, bit pto, bit rearm);
    logic [31:0] pend;
    apb_rd(NVU_REG_IRQ_PEND, pend);
    check_eq({tag, ": PTO event"}, pto, pend[NVU_EVT_PTO]);
    check_eq({tag, ": REARM event"}, rearm, pend[NVU_EVT_REARM]);
    check_eq({tag, ": DETECT event"}, 0, pend[NVU_EVT_DETECT]);
    check_eq({tag, ": DROPPED event"}, model_dropped_event, pend[NVU_EVT_DROPPED]);
    apb_wr(NVU_REG_IRQ_PEND, pend);
    model_dropped_event = 0;
  endtask

  task automatic test_rx_fail();
    longint unsigned write_cycle;
    longint unsigned hunt_cycle;
    logic [39:0] tx_ts;
    logic [31:0] saved[26];
    logic [31:0] data;

    // a TX set first, whose TX_TS the receptions must leave alone
    calibrate_time();
    load_code();
    setup_short_tx(16'($urandom));
    start_tx(write_cycle, tx_ts);
    model_open(1, 0, tx_ts, 0);
    wait_idle(100, "TX");
    model_end(0);
    check_results("TX ahead of the receptions");
    apb_wr(NVU_REG_IRQ_PEND, 32'h3FFFF);

    apb_wr(NVU_REG_PTO, RX_PTO);
    apb_wr(NVU_REG_CTRL, 32'(1 << NVU_CTRL_COMMIT));

    // single failure
    start_rx(write_cycle);
    wait_idle(200, "RX with PTO");
    check_eq("RX: first hunting cycle after the write", NVU_RX_IMM_CYC, rx_first - write_cycle);
    model_open(0, 1, 0, 0);
    model_end(1);
    check_results("RX PTO");
    check_rx_events("RX PTO", 1, 0);
    apb_rd(NVU_REG_STATUS, data);
    check_eq("RX PTO: CIR_VALID", 0, data[NVU_STATUS_CIR_VALID]);

    // two failures with auto re-arm
    apb_wr(NVU_REG_MODE, SHORT_MODE | (1 << NVU_MODE_REARM));
    apb_wr(NVU_REG_CTRL, 32'(1 << NVU_CTRL_COMMIT));
    start_rx(write_cycle);
    hunt_cycle = write_cycle + NVU_RX_IMM_CYC;
    to_cycle(hunt_cycle + RX_PTO + 40);
    model_open(0, 1, 0, 0);
    model_end(1);
    check_results("re-arm, first failure");
    check_rx_events("re-arm, first failure", 1, 1);
    apb_expect(NVU_REG_STATUS, 32'(1 << NVU_STATUS_BUSY) | 32'(NVU_PH_RX_HUNT),
               "re-arm: hunting again");
    to_cycle(hunt_cycle + 2 * RX_PTO + 80);
    model_open(0, 1, 0, 0);
    model_end(1);
    check_results("re-arm, second failure");
    check_rx_events("re-arm, second failure", 1, 1);

    // failures under hold are dropped
    apb_wr(NVU_REG_HOLD, 32'h1);
    snapshot_results(saved);
    to_cycle(hunt_cycle + 3 * RX_PTO + 120);
    model_open(0, 1, 0, 1);
    model_end(1);
    check_results("re-arm under hold");
    check_rx_events("re-arm under hold", 1, 1);
    compare_snapshot(saved, "re-arm under hold");

    apb_wr(NVU_REG_CTRL, 32'(1 << NVU_CTRL_ABORT));
    wait_idle(10, "abort of the re-armed RX");
    apb_rd(NVU_REG_IRQ_PEND, data);
    check_eq("abort: ABORTED event", 1, data[NVU_EVT_ABORTED]);
    apb_expect(NVU_REG_RES_FRAME, model_frame, "abort: RES_FRAME");
    check_true("abort: afe_rx_en low", afe_rx_en === 1'b0, $sformatf("%b", afe_rx_en));
  endtask

  // ==========================================================================
  // Test: HOLD write around a failed opening
  // ==========================================================================
  // A reception that fails before its SFD opens its set in the cycle after
  // the PTO expiry, found here as the cycle before PTO first reads set.
  localparam int SWEEP_PTO = 100;

  task automatic test_rx_hold_sweep();
    longint unsigned write_cycle;
    longint unsigned seen[2];
    longint unsigned open_offset;
    longint unsigned hold_cycle;
    logic [31:0] data;
    bit held;

    host.idle_max = 0;
    load_code();
    apb_wr(NVU_REG_MODE, SHORT_MODE);
    apb_wr(NVU_REG_PSR, SHORT_PSR);
    apb_wr(NVU_REG_PTO, SWEEP_PTO);
    apb_wr(NVU_REG_CTRL, 32'(1 << NVU_CTRL_COMMIT));

    for (int parity = 0; parity < 2; parity++) begin
      start_rx(write_cycle);
      pend_watch(NVU_EVT_PTO, write_cycle + 2 + parity, write_cycle + SWEEP_PTO + 40, seen[parity]);
      check_true("PTO seen", seen[parity] != 0, $sformatf("parity %0d", parity));
      seen[parity] -= write_cycle;
      check_eq("RX: first hunting cycle after the write", NVU_RX_IMM_CYC, rx_first - write_cycle);
      wait_idle(20, "RX");
      model_open(0, 1, 0, 0);
      model_end(1);
      check_results("RX for event location");
      apb_wr(NVU_REG_IRQ_PEND, 32'h3FFFF);
    end
    check_true("PTO reads set at the same cycle in both runs",
               seen[0] == seen[1] + 1 || seen[1] == seen[0] + 1, $sformatf(
               "%0d and %0d", seen[0], seen[1]));
    // The end events rise with STATS_VALID, STATS_DELAY cycles after the failure opens its set
    open_offset = ((seen[0] < seen[1]) ? seen[0] : seen[1]) - 1 - STATS_DELAY;
    $display("PTO failure %0d cycles after the RX start", open_offset);
    check_eq("PTO failure in the cycle after the expiry at H + PTO", NVU_RX_IMM_CYC + SWEEP_PTO + 1,
             open_offset);

    for (longint offset = -3; offset <= 2; offset++) begin
      string tag = $sformatf("HOLD write at failure open offset %0d", offset);
      start_rx(write_cycle);
      to_cycle(write_cycle + open_offset + offset - 1);
      apb_wr(NVU_REG_HOLD, 32'h1);
      hold_cycle = host.done_cycle - write_cycle;
      check_eq({tag, ": completing cycle"}, open_offset + offset, hold_cycle);
      wait_idle(20, tag);
      held = hold_cycle < open_offset;
      $display("%s: %s", tag, string'(held ? "dropped" : "opened"));
      model_open(0, 1, 0, held);
      model_end(1);
      check_results(tag);
      apb_wr(NVU_REG_HOLD, 32'h0);
      apb_wr(NVU_REG_IRQ_PEND, 32'h3FFFF);
      model_dropped_event = 0;
    end
  endtask

  // ==========================================================================
  // Test: CIR windows before publication
  // ==========================================================================
  task automatic cir_probe(string tag);
    logic [15:0] addr;
    logic [31:0] data;
    logic [31:0] status;
    int unsigned read_waits;
    logic [15:0] addresses[$];

    addresses = '{
        NVU_WIN_CIR0,
        NVU_WIN_CIR0 + 4,
        NVU_WIN_CIR0 + 16'hFFC,
        NVU_WIN_CIR1,
        NVU_WIN_CIR1 + 4,
        NVU_WIN_CIR1 + 16'hFFC
    };
    for (int index = 0; index < 20; index++)
      addresses.push_back((($urandom_range(1, 0
                          ) == 0) ? NVU_WIN_CIR0 : NVU_WIN_CIR1) + 16'($urandom_range(1023, 0
                          ) * 4));

    apb_rd(NVU_WIN_CIR1 + 16'h2, data, 1);

    foreach (addresses[index]) begin
      addr = addresses[index];
      apb_rd(NVU_REG_STATUS, status);
      check_eq({tag, ": CIR_VALID before publication"}, 0, status[NVU_STATUS_CIR_VALID]);
      apb_rd(addr, data);
      read_waits = host.last_waits;
      check_eq($sformatf("%s: CIR read at 0x%04h", tag, addr), 0, data);
      check_eq($sformatf("%s: wait states of an unpublished CIR read", tag), 1, read_waits);
      apb_wr(addr, $urandom, 1);
      check_eq($sformatf("%s: CIR write waits equal read waits", tag), read_waits, host.last_waits);
    end
  endtask

  task automatic test_cir_window();
    longint unsigned write_cycle;
    logic [39:0] tx_ts;

    cir_probe("after reset");
    load_code();
    setup_short_tx(16'($urandom));
    start_tx(write_cycle, tx_ts);
    cir_probe("during TX");
    wait_idle(100, "TX");
    cir_probe("after TX");

    apb_wr(NVU_REG_PTO, 32'd3000);
    apb_wr(NVU_REG_CTRL, 32'(1 << NVU_CTRL_COMMIT));
    start_rx(write_cycle);
    cir_probe("during RX");
    wait_idle(400, "RX");
    cir_probe("after a failed RX");
  endtask

  // ==========================================================================
  // Test: TX and RX buffers
  // ==========================================================================
  localparam int BUF_WORDS = NVU_WIN_BUF_BYTES / 4;

  task automatic test_buffers();
    logic [31:0] image[BUF_WORDS];
    logic [31:0] data;
    logic [31:0] rx_image[BUF_WORDS];
    longint unsigned write_cycle;
    logic [39:0] tx_ts;
    longint unsigned last_offset;
    int busy_writes = 0;

    // TX buffer while idle
    for (int word = 0; word < BUF_WORDS; word++) begin
      image[word] = $urandom;
      apb_wr(NVU_WIN_TX_BUF + 16'(4 * word), image[word]);
    end
    for (int word = 0; word < BUF_WORDS; word++)
      apb_expect(NVU_WIN_TX_BUF + 16'(4 * word), image[word], $sformatf("TX buffer word %0d", word
                 ));
    apb_expect(NVU_REG_ERR, 0, "ERR after idle buffer writes");

    // misaligned and unmapped window addresses
    apb_wr(NVU_WIN_TX_BUF + 16'h21, ~image[8], 1);
    apb_expect(NVU_WIN_TX_BUF + 16'h20, image[8], "TX buffer after a misaligned write");
    apb_rd(NVU_WIN_RX_BUF + 16'h2, data, 1);
    apb_rd(NVU_WIN_RX_BUF + NVU_WIN_BUF_BYTES, data, 1);
    apb_wr(NVU_WIN_RX_BUF + NVU_WIN_BUF_BYTES, 32'h0, 1);
    apb_rd(NVU_WIN_CIR0 - 4, data, 1);

    // partial strobes are refused
    apb_wr(NVU_WIN_TX_BUF + 16'h10, ~image[4], 1, 4'h3);
    apb_expect(NVU_WIN_TX_BUF + 16'h10, image[4], "TX buffer after a partial-strobe write");

    // writes during a TX, the first in the cycle after the start
    load_code();
    setup_short_tx(16'($urandom));
    host.idle_max = 0;
    start_tx(write_cycle, tx_ts);
    apb_wr(NVU_WIN_TX_BUF, ~image[0]);
    check_eq("first busy write: setup in the cycle after the start", write_cycle + 3,
             host.done_cycle);
    busy_writes++;
    host.idle_max = 3;
    while (host.cycle < write_cycle + NVU_TX_IMM_CYC + 280) begin
      int word = $urandom_range(BUF_WORDS - 1, 0);
      apb_wr(NVU_WIN_TX_BUF + 16'(4 * word), $urandom);
      busy_writes++;
      apb_expect(NVU_WIN_TX_BUF + 16'(4 * word), 0, "TX buffer read while busy");
    end
    apb_rd(NVU_REG_ERR, data);
    check_eq("ERR.BUSY_TXBUF after busy writes", 1, data[NVU_ERR_BUSY_TXBUF]);
    check_eq("ERR other flags after busy writes", 0, data & ~(32'(1 << NVU_ERR_BUSY_TXBUF)));
    apb_rd(NVU_REG_IRQ_PEND, data);
    check_eq("BUSY_WR event after busy writes", 1, data[NVU_EVT_BUSY_WR]);
    wait_idle(100, "TX with buffer writes");
    check_true("busy writes made", busy_writes > 20, $sformatf("%0d", busy_writes));

    for (int word = 0; word < BUF_WORDS; word++)
      apb_expect(NVU_WIN_TX_BUF + 16'(4 * word), image[word], $sformatf(
                 "TX buffer word %0d after the TX", word));
    apb_wr(NVU_REG_ERR, 32'(1 << NVU_ERR_BUSY_TXBUF));
    apb_expect(NVU_REG_ERR, 0, "ERR after W1C");
    apb_wr(NVU_REG_IRQ_PEND, 32'(1 << NVU_EVT_BUSY_WR));
    apb_rd(NVU_REG_IRQ_PEND, data);
    check_eq("BUSY_WR after W1C", 0, data[NVU_EVT_BUSY_WR]);
    check_eq("TX_DONE kept by the W1C of BUSY_WR", 1, data[NVU_EVT_TX_DONE]);

    // setup phase around the first idle cycle, the one after the last sample
    last_offset   = tx_last - write_cycle;
    host.idle_max = 0;
    for (longint offset = -2; offset <= 1; offset++) begin
      int word = 100 + int'(offset);
      logic [31:0] value = $urandom;
      longint unsigned setup_cycle;
      bit accepted;

      start_tx(write_cycle, tx_ts);
      to_cycle(write_cycle + last_offset + 1 + offset);
      apb_wr(NVU_WIN_TX_BUF + 16'(4 * word), value);
      setup_cycle = host.done_cycle - 2;
      check_eq("setup cycle of the write at the end of BUSY",
               write_cycle + last_offset + 1 + offset, setup_cycle);
      wait_idle(20, "TX");
      accepted = setup_cycle > tx_last;
      $display("TX buffer write set up %0d cycles after the last sample: %s", offset + 1,
               string'(accepted ? "accepted" : "refused"));
      if (accepted) image[word] = value;
      apb_expect(NVU_WIN_TX_BUF + 16'(4 * word), image[word], $sformatf(
                 "TX buffer word set up %0d cycles after the last sample", offset + 1));
      apb_rd(NVU_REG_ERR, data);
      check_eq("ERR.BUSY_TXBUF at the end of BUSY", !accepted, data[NVU_ERR_BUSY_TXBUF]);
      apb_rd(NVU_REG_IRQ_PEND, data);
      check_eq("BUSY_WR at the end of BUSY", !accepted, data[NVU_EVT_BUSY_WR]);
      apb_wr(NVU_REG_ERR, 32'h3F);
      apb_wr(NVU_REG_IRQ_PEND, 32'h3FFFF);
    end
    host.idle_max = 3;

    // RX buffer reads and refused writes
    for (int word = 0; word < BUF_WORDS; word++)
      apb_rd(NVU_WIN_RX_BUF + 16'(4 * word), rx_image[word]);
    for (int index = 0; index < 32; index++) begin
      int word = $urandom_range(BUF_WORDS - 1, 0);
      apb_wr(NVU_WIN_RX_BUF + 16'(4 * word), ~rx_image[word], 1);
      apb_expect(NVU_WIN_RX_BUF + 16'(4 * word), rx_image[word], $sformatf(
                 "RX buffer word %0d after a refused write", word));
    end
  endtask

  // ==========================================================================
  // Test: system time reads
  // ==========================================================================
  // Bit 32 of the system time first sets 2^22 cycles after reset, which is
  // out of reach here, so SYS_TIME_HI is only seen as zero.
  task automatic test_sys_time();
    logic [31:0] low;
    logic [31:0] high;
    logic [31:0] next_low;
    longint unsigned first_cycle;
    longint unsigned gap;

    for (int index = 0; index < 12; index++) begin
      host.idle_max = 0;
      apb_rd(NVU_REG_SYS_TIME_LO, low);
      first_cycle = host.done_cycle;
      idle_cycles($urandom_range(index * 40, 0));
      apb_rd(NVU_REG_SYS_TIME_LO, next_low);
      gap = host.done_cycle - first_cycle;
      check_eq("SYS_TIME_LO bits [9:0]", 0, low[9:0]);
      check_eq($sformatf("SYS_TIME_LO advance over %0d cycles", gap), 32'(gap * 1024),
               next_low - low);
      apb_expect(NVU_REG_SYS_TIME_HI, 0, "SYS_TIME_HI before bit 32 sets");
    end
  endtask

  // ==========================================================================
  // Test: interrupt line and same-cycle W1C
  // ==========================================================================

  // Locates the cycle V in which an event bit of a TX first reads set, then
  // sweeps a W1C of that bit over the cycles around V - 1.
  task automatic w1c_sweep(int bit_index, string name, output longint unsigned visible);
    longint unsigned write_cycle;
    longint unsigned seen[2];
    logic [39:0] tx_ts;
    logic [31:0] data;

    for (int parity = 0; parity < 2; parity++) begin
      start_tx(write_cycle, tx_ts);
      pend_watch(bit_index, write_cycle + 2 + parity, write_cycle + 360, seen[parity]);
      check_true({name, " seen"}, seen[parity] != 0, $sformatf("parity %0d", parity));
      seen[parity] -= write_cycle;
      wait_idle(100, "TX");
      apb_wr(NVU_REG_IRQ_PEND, 32'h3FFFF);
      apb_expect(NVU_REG_IRQ_PEND, 0, "IRQ_PEND after W1C of every bit");
      check_true("irq low after W1C", irq === 1'b0, $sformatf("%b", irq));
    end
    visible = (seen[0] < seen[1]) ? seen[0] : seen[1];
    $display("%s first reads set %0d cycles after the start", name, visible);
    check_true({name, " reads set at the same cycle in both runs"},
               seen[0] == seen[1] + 1 || seen[1] == seen[0] + 1, $sformatf(
               "%0d and %0d", seen[0], seen[1]));

    for (longint offset = -3; offset <= 2; offset++) begin
      longint unsigned clear_cycle;
      start_tx(write_cycle, tx_ts);
      to_cycle(write_cycle + visible - 1 + offset - 1);
      apb_wr(NVU_REG_IRQ_PEND, 32'(1 << bit_index));
      clear_cycle = host.done_cycle - write_cycle;
      check_eq($sformatf("%s W1C at V offset %0d: completing cycle", name, offset - 1),
               visible - 1 + offset, clear_cycle);
      wait_idle(100, "TX");
      apb_rd(NVU_REG_IRQ_PEND, data);
      $display("W1C of %s in cycle V%0d: bit %s", name, offset - 1,
               string'(data[bit_index] ? "kept" : "cleared"));
      check_eq($sformatf("%s after a W1C completing at V offset %0d", name, offset - 1),
               clear_cycle < visible, data[bit_index]);
      apb_wr(NVU_REG_IRQ_PEND, 32'h3FFFF);
    end
  endtask

  task automatic test_irq();
    longint unsigned write_cycle;
    longint unsigned visible;
    logic [39:0] tx_ts;
    logic [31:0] data;
    int first_samples;

    host.idle_max = 0;
    load_code();
    setup_short_tx(16'($urandom));
    apb_wr(NVU_REG_IRQ_EN, 32'hFFFF_FFFF);
    apb_expect(NVU_REG_IRQ_EN, 32'h3FFFF, "IRQ_EN read back");
    first_samples = irq_samples;

    // TX_DONE, raised by the sequencer
    w1c_sweep(NVU_EVT_TX_DONE, "TX_DONE", visible);
    check_eq("TX_DONE visible with STATS_VALID, two cycles plus STATS_DELAY after the last sample",
             tx_last - write_cycle_of_last_tx + 2 + STATS_DELAY, visible);
    check_true("irq compared on IRQ_PEND reads", irq_samples - first_samples > 300, $sformatf(
               "%0d", irq_samples - first_samples));

    // DROPPED, raised by the host
    apb_wr(NVU_REG_HOLD, 32'h1);
    w1c_sweep(NVU_EVT_DROPPED, "DROPPED", visible);
    apb_wr(NVU_REG_HOLD, 32'h0);

    // enables masking a pending bit
    start_tx(write_cycle, tx_ts);
    wait_idle(100, "TX");
    apb_wr(NVU_REG_IRQ_EN, 32'(1 << NVU_EVT_RX_DONE));
    apb_rd(NVU_REG_IRQ_PEND, data);
    check_eq("TX_DONE pending", 1, data[NVU_EVT_TX_DONE]);
    check_eq("RX_DONE not pending", 0, data[NVU_EVT_RX_DONE]);
    check_eq("irq with TX_DONE masked", 0, irq);
    apb_wr(NVU_REG_IRQ_EN, 32'(1 << NVU_EVT_TX_DONE));
    idle_cycles(1);
    check_eq("irq with TX_DONE enabled", 1, irq);
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "";
    if (!$value$plusargs("seedname=%s", seed_name)) seed_name = "default";
    void'($value$plusargs("watchdog=%d", watchdog_limit));
    host.idle_max = 3;

    wait (rst_n === 1'b0);
    wait (rst_n === 1'b1);
    idle_cycles(4);

    case (test_name)
      "result_set":    test_result_set();
      "hold_sweep":    test_hold_sweep();
      "stats_timing":  test_stats_timing();
      "rx_hold_sweep": test_rx_hold_sweep();
      "rx_fail":       test_rx_fail();
      "cir_window":    test_cir_window();
      "buffers":       test_buffers();
      "sys_time":      test_sys_time();
      "irq":           test_irq();
      default:         fail("test selection", "a known +test name", test_name);
    endcase

    idle_cycles(4);
    if (check_count == 0) fail("no checks ran", ">0", "0");
    if (error_count != 0) begin
      $display("TEST FAILED: %s, seed %s, %0d of %0d checks failed", test_name, seed_name,
               error_count, check_count);
      $fatal(1, "failed");
    end
    $display("%s: %0d checks, %0d irq samples", test_name, check_count, irq_samples);
    $display("TEST PASSED");
    $finish;
  end

endmodule
