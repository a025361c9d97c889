// ============================================================================
// nvu_apb_host.sv : APB4 host model with protocol checks
// ============================================================================

`timescale 1ns / 1ps

module nvu_apb_host #(
    parameter integer AW = 16,
    parameter integer DW = 32
) (
    input  logic          clk,
    output logic [AW-1:0] paddr,
    output logic          psel,
    output logic          penable,
    output logic          pwrite,
    output logic [DW-1:0] pwdata,
    output logic [   3:0] pstrb,
    output logic [   2:0] pprot,
    input  logic [DW-1:0] prdata,
    input  logic          pready,
    input  logic          pslverr
);

  // --------------------------------------------------------------------------
  // Settings, changed by the test at any time
  // --------------------------------------------------------------------------
  int unsigned idle_max  = 3;     // random idle cycles before a transfer, 0 for back-to-back
  int unsigned wait_max  = 8;     // wait states allowed before the host gives up
  bit          quiet     = 1'b1;

  // --------------------------------------------------------------------------
  // Results of the last transfer
  // --------------------------------------------------------------------------
  longint unsigned cycle       = 0;   // rising edges since time zero
  longint unsigned done_cycle  = 0;   // value of cycle in the completing cycle
  int unsigned     last_waits  = 0;
  int unsigned     transfers   = 0;

  semaphore bus_lock = new(1);

  initial begin
    paddr   = '0;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    pwdata  = '0;
    pstrb   = '0;
    pprot   = '0;
  end

  always @(posedge clk) cycle = cycle + 1;

  function automatic void fail(string msg);
    $display("TEST FAILED: apb %s, cycle %0d, time %0t", msg, cycle, $time);
    $fatal(1, "apb protocol");
  endfunction

  // --------------------------------------------------------------------------
  // One transfer
  // --------------------------------------------------------------------------
  // Requests change 1 ns after a rising edge and the slave outputs are
  // sampled at the falling edge, so nothing races the clock edge. A transfer
  // called right at that drive point starts its setup phase in the current
  // cycle, which keeps back-to-back transfers free of idle cycles.
  realtime edge_time = -1.0;

  always @(posedge clk) edge_time = $realtime;

  task automatic to_drive_point();
    if ($realtime != edge_time + 1.0) begin
      @(posedge clk);
      #1;
    end
  endtask

  task automatic transfer(input logic write, input logic [AW-1:0] addr, input logic [DW-1:0] wdata,
                          input logic [3:0] strb, output logic [DW-1:0] rdata, output logic err);
    int unsigned gap;
    int unsigned waits;

    bus_lock.get(1);
    to_drive_point();

    // idle gap
    gap = (idle_max == 0) ? 0 : $urandom_range(idle_max, 0);
    repeat (gap) begin
      @(posedge clk);
      #1;
    end

    // setup phase
    paddr   = addr;
    pwrite  = write;
    pwdata  = write ? wdata : DW'($urandom);
    pstrb   = write ? strb : 4'h0;
    pprot   = 3'($urandom);
    psel    = 1'b1;
    penable = 1'b0;
    @(posedge clk);
    #1;

    // access phase
    penable = 1'b1;
    waits   = 0;
    forever begin
      @(negedge clk);
      if ($isunknown(pready)) fail($sformatf("pready unknown at 0x%04h", addr));
      if (pready) begin
        if ($isunknown(pslverr)) fail($sformatf("pslverr unknown at 0x%04h", addr));
        err   = pslverr;
        rdata = prdata;
        if (!write && !err && $isunknown(rdata))
          fail($sformatf("prdata unknown at 0x%04h: %h", addr, rdata));
        break;
      end
      waits++;
      if (waits > wait_max) fail($sformatf("no pready after %0d wait states at 0x%04h", waits, addr));
    end
    done_cycle = cycle;
    last_waits = waits;
    transfers++;
    @(posedge clk);
    #1;

    // back to idle
    psel    = 1'b0;
    penable = 1'b0;
    pwdata  = DW'($urandom);
    paddr   = AW'($urandom);

    if (!quiet)
      $display("apb %s 0x%04h %08h strb %h err %0d waits %0d", write ? "wr" : "rd", addr,
               write ? wdata : rdata, strb, err, waits);
    bus_lock.put(1);
  endtask

  // --------------------------------------------------------------------------
  // Host tasks
  // --------------------------------------------------------------------------
  task automatic apb_write(input logic [AW-1:0] addr, input logic [DW-1:0] data,
                           input logic [3:0] strb = 4'hF, output logic err);
      logic [DW-1:0] unused;
    transfer(1'b1, addr, data, strb, unused, err);
  endtask

  task automatic apb_read(input logic [AW-1:0] addr, output logic [DW-1:0] data, output logic err);
      transfer(1'b0, addr, '0, 4'h0, data, err);
  endtask

  // --------------------------------------------------------------------------
  // Protocol checks
  // --------------------------------------------------------------------------
  logic          prev_access = 1'b0;
  logic          prev_ready = 1'b0;
  logic [AW-1:0] prev_addr;
  logic          prev_write;
  logic [DW-1:0] prev_wdata;

  always @(negedge clk) begin
    if (prev_access && !prev_ready) begin
      if (!(psel && penable)) fail("transfer dropped in access phase");
      if (paddr != prev_addr || pwrite != prev_write || (pwrite && pwdata != prev_wdata))
        fail("request changed while waiting");
    end
    if (penable && !psel) fail("penable without psel");
    prev_access = psel && penable;
    prev_ready  = pready;
    prev_addr   = paddr;
    prev_write  = pwrite;
    prev_wdata  = pwdata;
  end

endmodule
