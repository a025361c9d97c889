// ============================================================================
// nvu_peer_model.sv : device firmware and two-way ranging responder
// ============================================================================

`timescale 1ns / 1ps

module nvu_peer_model (
    input  logic        clk,
    input  logic        irq,
    output logic [15:0] paddr,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    output logic [ 2:0] pprot,
    input  logic [31:0] prdata,
    input  logic        pready,
    input  logic        pslverr
);

  `include "nvu_params.vh"
  `include "nvu_regs.vh"

  localparam longint TIME_MOD = 64'h100_0000_0000;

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
  // Firmware state
  // ==========================================================================
  int          apb_errors    = 0;
  string       apb_first_err = "";
  logic [31:0] events        = '0;     // events collected since the last clear_events

  // Reply of the last ranging exchange
  logic [39:0] reply_rx_ts;
  logic [39:0] reply_dx_time;
  logic [39:0] reply_tx_ts;
  int          replies_planned = 0;

  // ==========================================================================
  // Register access
  // ==========================================================================
  // Accesses queue for one server process, so every call site holds only the
  // queueing and the transfer code exists once.
  typedef struct {
    logic        write;
    logic [15:0] address;
    logic [31:0] data;
  } request_t;

  request_t    requests [$];
  logic [31:0] reply_data [int];
  logic        reply_err  [int];
  int          issued = 0;
  int          served = 0;

  initial begin
    request_t    request;
    logic [31:0] data;
    logic        err;
    forever begin
      wait (requests.size() > 0);
      request = requests.pop_front();
      host.transfer(request.write, request.address, request.data, 4'hF, data, err);
      reply_data[served] = data;
      reply_err[served]  = err;
      served++;
    end
  end

  task automatic access(input logic write, input logic [15:0] address, input logic [31:0] data,
                        output logic [31:0] rdata);
    request_t request;
    int       ticket;
    ticket = issued++;
    request.write   = write;
    request.address = address;
    request.data    = data;
    requests.push_back(request);
    wait (served > ticket);
    rdata = reply_data[ticket];
    if (reply_err[ticket]) begin
      apb_errors++;
      if (apb_first_err == "")
        apb_first_err = $sformatf("pslverr on %s 0x%03h", write ? "write" : "read", address);
    end
    reply_data.delete(ticket);
    reply_err.delete(ticket);
  endtask

  task automatic write_reg(input logic [15:0] address, input logic [31:0] data);
    logic [31:0] unused;
    access(1'b1, address, data, unused);
  endtask

  task automatic read_reg(input logic [15:0] address, output logic [31:0] data);
    access(1'b0, address, 32'h0, data);
  endtask

  // Result and time registers are 40-bit pairs, low word first
  task automatic read_time(input logic [15:0] low_address, output logic [39:0] value);
    logic [31:0] low;
    logic [31:0] high;
    read_reg(low_address, low);
    read_reg(low_address + 16'd4, high);
    value = {high[7:0], low};
  endtask

  task automatic command(input int bits);
    write_reg(NVU_REG_CTRL, 32'(bits));
  endtask

  // ==========================================================================
  // Events
  // ==========================================================================
  task automatic clear_events();
    logic [31:0] pending;
    read_reg(NVU_REG_IRQ_PEND, pending);
    if (pending != 0) write_reg(NVU_REG_IRQ_PEND, pending);
    events = '0;
  endtask

  // Collect pending events into the events word, clearing them at the block
  task automatic poll_events();
    logic [31:0] pending;
    read_reg(NVU_REG_IRQ_PEND, pending);
    if (pending != 0) begin
      write_reg(NVU_REG_IRQ_PEND, pending);
      events |= pending;
    end
  endtask

  // Wait until any event of mask has been seen, or limit cycles have passed
  task automatic wait_events(input logic [31:0] mask, input int limit, output bit seen);
    longint unsigned deadline;
    deadline = host.cycle + longint'(limit);
    seen = 1'b0;
    forever begin
      if ((events & mask) != 0) begin
        seen = 1'b1;
        return;
      end
      if (host.cycle >= deadline) return;
      if (irq === 1'b1) poll_events();
      else @(posedge clk);
    end
  endtask

  // ==========================================================================
  // Ranging responder
  // ==========================================================================
  // Firmware of the responding side: wait for the poll, read its RX
  // timestamp, schedule the reply reply_units later on a sample boundary and
  // report the reply TX timestamp. ok is clear when any step did not happen.
  task automatic respond(input longint reply_units, input int limit, output bit ok);
    bit          seen;
    logic [39:0] dx;
    logic [31:0] frame;

    ok = 1'b0;
    wait_events((1 << NVU_EVT_TS_READY) | (1 << NVU_EVT_PTO) | (1 << NVU_EVT_SFDTO)
                | (1 << NVU_EVT_FTO) | (1 << NVU_EVT_SFD_FAIL), limit, seen);
    if (!seen || !events[NVU_EVT_TS_READY]) return;
    read_reg(NVU_REG_RES_FRAME, frame);
    if (!frame[NVU_RES_TS_VALID] || frame[NVU_RES_IS_TX]) return;
    read_time(NVU_REG_RX_TS_LO, reply_rx_ts);

    // reply time on a sample boundary, as the delayed-time register keeps it
    dx = 40'((longint'(reply_rx_ts) + reply_units + 127) % TIME_MOD);
    dx[6:0] = 7'd0;
    reply_dx_time = dx;
    replies_planned++;

    wait_events(1 << NVU_EVT_RX_DONE, limit, seen);
    if (!seen) return;
    write_reg(NVU_REG_DX_TIME_LO, dx[31:0]);
    write_reg(NVU_REG_DX_TIME_HI, {24'd0, dx[39:32]});
    command((1 << NVU_CTRL_COMMIT));
    events = '0;
    command((1 << NVU_CTRL_TX_START) | (1 << NVU_CTRL_DELAYED));
    wait_events((1 << NVU_EVT_TX_DONE) | (1 << NVU_EVT_LATE), limit, seen);
    if (!seen || events[NVU_EVT_LATE]) return;
    read_time(NVU_REG_TX_TS_LO, reply_tx_ts);
    ok = 1'b1;
  endtask

endmodule
