// ============================================================================
// nvu_tb_top.sv : top-level bench for control, registers and TX
// ============================================================================

`timescale 1ns / 1ps

module nvu_tb_top;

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

  // rst_n falls after time zero so that the asynchronous reset has an edge.
  // Flops behind a reset synchronizer whose random initial output is already
  // low still wait for the first clock edge, so the ports are checked only
  // from the first falling edge after a rising edge in reset.
  initial begin
    clk   = 1'b0;
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
  end

  always #(CLK_HALF) clk = ~clk;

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

  // ==========================================================================
  // Run context
  // ==========================================================================
  string           test_name;
  string           seed_name;
  string           out_dir;
  string           mode_name = "-";
  int              error_count = 0;
  int              check_count = 0;
  longint unsigned watchdog_limit = 3_000_000;

  // ==========================================================================
  // Cycle count and reset tracking
  // ==========================================================================
  // abs_cycle counts rising edges since time zero. sys_cycle is the cycle
  // index since the logic left reset (cycle 0 starts at the second rising
  // edge after rst_n rises) and is negative while the logic is in reset.
  longint unsigned abs_cycle = 0;
  longint          sys_cycle = -1;
  int              release_edges = 0;
  longint unsigned epoch_base = 0;
  bit              reset_seen = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_edges <= 0;
      sys_cycle     <= -1;
    end else begin
      if (release_edges < 2) release_edges <= release_edges + 1;
      if (release_edges == 1) sys_cycle <= 0;
      else if (sys_cycle >= 0) sys_cycle <= sys_cycle + 1;
    end
  end

  always @(posedge clk) begin
    abs_cycle <= abs_cycle + 1;
    if (!rst_n) reset_seen <= 1'b1;
  end

  // host.cycle and abs_cycle count the same edges
  always @(negedge clk) begin
    if (sys_cycle == 0) begin
      epoch_base = abs_cycle;
      dump($sformatf("C %0d", epoch_base));
    end
  end

  function automatic longint sys_of_abs(longint unsigned cycle);
    return longint'(cycle) - longint'(epoch_base);
  endfunction

  function automatic logic [39:0] time_of(longint cycle);
    return 40'(cycle * 1024);
  endfunction

  // ==========================================================================
  // ADC noise
  // ==========================================================================
  localparam int AdcNoise = 3;

  always @(negedge clk) begin
    for (int lane = 0; lane < 16; lane++) begin
      adc_i[lane*8+:8] = 8'($signed($urandom_range(2 * AdcNoise, 0)) - AdcNoise);
      adc_q[lane*8+:8] = 8'($signed($urandom_range(2 * AdcNoise, 0)) - AdcNoise);
    end
  end

  // ==========================================================================
  // Checks
  // ==========================================================================
  int failure_kinds[string];

  function automatic void fail(string what, string expected, string seen);
    error_count++;
    if (failure_kinds.exists(what)) failure_kinds[what]++;
    else failure_kinds[what] = 1;
    if (error_count <= 40)
      $display("TEST FAILED: %s: %s, mode %s, seed %s, cycle %0d, expected %s, seen %s", test_name,
               what, mode_name, seed_name, sys_cycle, expected, seen);
  endfunction

  function automatic void check_eq(string what, logic [63:0] expected, logic [63:0] seen);
    check_count++;
    if (seen !== expected) fail(what, $sformatf("0x%0h", expected), $sformatf("0x%0h", seen));
  endfunction

  function automatic void check_true(string what, bit condition, string detail = "");
    check_count++;
    if (!condition) fail(what, "true", detail == "" ? "false" : detail);
  endfunction

  // ==========================================================================
  // Port monitor and dump
  // ==========================================================================
  int     dump_fd;
  logic   prev_tx_en = 1'b0;
  logic   prev_rx_en = 1'b0;
  logic   prev_irq = 1'b0;
  longint tx_en_rise = -1;
  longint tx_en_fall = -1;
  longint rx_en_rise = -1;
  longint rx_en_fall = -1;
  longint irq_rise = -1;
  longint irq_rises[$];
  bit     rx_window = 1'b0;   // afe_rx_en may be high while set
  int     pulse_count = 0;
  bit     pulse_window = 1'b0;  // pulses are expected while set
  bit     abort_grace = 1'b0;   // units may still drain after an abort

  function automatic void dump(string line);
    if (dump_fd != 0) $fdisplay(dump_fd, "%s", line);
  endfunction

  always @(negedge clk) begin
    if (reset_seen && rst_n !== 1'bx) begin

      // reset values at the ports
      if (sys_cycle < 0) begin
        check_true("pready low in reset", pready === 1'b0, $sformatf("pready %b", pready));
        check_true("ports quiet in reset",
                   irq === 1'b0 && afe_rx_en === 1'b0 && afe_tx_en === 1'b0 && tx_pulse === 16'h0,
                   $sformatf("irq %b rx_en %b tx_en %b pulse %h", irq, afe_rx_en, afe_tx_en, tx_pulse));
        check_true("afe_gain in reset", afe_gain === {5'd16, 5'd16}, $sformatf("%h", afe_gain));
      end else begin
        if ($isunknown({irq, afe_rx_en, afe_tx_en, tx_pulse, afe_gain}))
          fail("port unknown", "known", $sformatf("irq %b rx %b tx %b pulse %h gain %h", irq,
                                                  afe_rx_en, afe_tx_en, tx_pulse, afe_gain));
      end

      // pulses
      if (tx_pulse !== 16'h0) begin
        for (int lane = 0; lane < NVU_LANES; lane++) begin
          logic [1:0] code;
          code = tx_pulse[2*lane+:2];
          if (code == 2'b10) fail("pulse code 2'b10", "00, 01 or 11", $sformatf("lane %0d", lane));
          if (code != 2'b00) begin
            dump($sformatf("P %0d %0d %0d", abs_cycle, lane, code == 2'b01 ? 1 : -1));
            pulse_count++;
          end
        end
        if (afe_tx_en !== 1'b1 && !abort_grace)
          fail("pulse with afe_tx_en low", "1", $sformatf("%b", afe_tx_en));
        if (!pulse_window)
          fail("pulse outside a frame", "16'h0", $sformatf("%h", tx_pulse));
      end

      // enable edges
      if (afe_tx_en !== prev_tx_en) begin
        dump($sformatf("E %0d tx %0d", abs_cycle, afe_tx_en));
        if (afe_tx_en) tx_en_rise = sys_cycle;
        else tx_en_fall = sys_cycle;
      end
      if (afe_rx_en !== prev_rx_en) begin
        dump($sformatf("E %0d rx %0d", abs_cycle, afe_rx_en));
        if (afe_rx_en) rx_en_rise = sys_cycle;
        else rx_en_fall = sys_cycle;
      end
      if (irq === 1'b1 && prev_irq !== 1'b1) begin
        irq_rise = sys_cycle;
        irq_rises.push_back(sys_cycle);
      end
      if (afe_rx_en === 1'b1 && !rx_window)
        fail("afe_rx_en outside a reception", "0", "1");
      if (afe_tx_en === 1'b1 && !pulse_window)
        fail("afe_tx_en outside a frame", "0", "1");
      prev_tx_en = afe_tx_en;
      prev_rx_en = afe_rx_en;
      prev_irq   = irq;
    end
  end

  // ==========================================================================
  // Watchdog
  // ==========================================================================
  always @(posedge clk) begin
    if (abs_cycle > watchdog_limit) begin
      $display("TEST FAILED: watchdog, test %s, cycle %0d", test_name, abs_cycle);
      $fatal(1, "watchdog");
    end
  end

  // ==========================================================================
  // Tests
  // ==========================================================================
  `include "nvu_tb_tests.sv"

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "";
    if (!$value$plusargs("seedname=%s", seed_name)) seed_name = "default";
    if (!$value$plusargs("outdir=%s", out_dir)) out_dir = ".";
    void'($value$plusargs("watchdog=%d", watchdog_limit));
    dump_fd = $fopen({out_dir, "/ports.txt"}, "w");
    if (dump_fd == 0) begin
      $display("TEST FAILED: cannot open %s/ports.txt", out_dir);
      $fatal(1, "dump");
    end
    dump($sformatf("# test %s seed %s", test_name, seed_name));

    env.run_test(test_name);

    dump("END");
    $fclose(dump_fd);
    if (check_count == 0) fail("no checks ran", ">0", "0");
    if (error_count != 0) begin
      foreach (failure_kinds[what]) $display("failed %0d times: %s", failure_kinds[what], what);
      $display("TEST FAILED: %s, %0d of %0d checks failed", test_name, error_count, check_count);
      $fatal(1, "failed");
    end
    $display("%s: %0d checks", test_name, check_count);
    $display("TEST PASSED");
    $finish;
  end

endmodule
