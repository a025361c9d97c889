// ============================================================================
// nvu_tx_chk.sv : transmitter port and abort assertions
// ============================================================================
module nvu_tx_chk (
    clk,
    rst_n,
    seq_tx_start,
    seq_abort,
    tx_pulse,
    tx_busy,
    tx_done
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic rst_n;
  input logic seq_tx_start;
  input logic seq_abort;
  input logic [NVU_LANES*NVU_PULSE_W-1:0] tx_pulse;
  input logic tx_busy;
  input logic tx_done;

  // ==========================================================================
  // Port values
  // ==========================================================================
  a_tx_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({tx_pulse, tx_busy, tx_done}))
  else $error("nvu_tx: unknown value on the pulse port or status");

  a_tx_idle_silent :
  assert property (@(posedge clk) disable iff (!rst_n) !tx_busy |-> (tx_pulse == '0))
  else $error("nvu_tx: pulse driven while idle");

  genvar lane;
  generate
    for (lane = 0; lane < NVU_LANES; lane++) begin : g_lane
      a_tx_code_legal :
      assert property (@(posedge clk) disable iff (!rst_n)
          tx_pulse[lane*NVU_PULSE_W+:NVU_PULSE_W] != 2'b10)
      else $error("nvu_tx: code 2'b10 driven on lane %0d", lane);
    end
  endgenerate

  // ==========================================================================
  // Frame end
  // ==========================================================================
  a_tx_done_busy :
  assert property (@(posedge clk) disable iff (!rst_n) tx_done |-> tx_busy)
  else $error("nvu_tx: tx_done while not busy");

  a_tx_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) tx_done |=> !tx_done)
  else $error("nvu_tx: tx_done longer than one cycle");

  // ==========================================================================
  // Abort
  // ==========================================================================
  a_tx_abort_silent :
  assert property (@(posedge clk) disable iff (!rst_n) seq_abort |=> (tx_pulse == '0))
  else $error("nvu_tx: pulse driven in the cycle after an abort");

  a_tx_abort_no_done :
  assert property (@(posedge clk) disable iff (!rst_n) seq_abort |=> !tx_done)
  else $error("nvu_tx: tx_done after an abort");

  // Age of the last abort while the unit stays busy
  logic abort_open;
  int unsigned abort_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_open <= 1'b0;
      abort_age  <= 0;
    end else if (seq_abort) begin
      abort_open <= 1'b1;
      abort_age  <= 1;
    end else if (abort_open && !tx_busy) begin
      abort_open <= 1'b0;
      abort_age  <= 0;
    end else if (abort_open) begin
      abort_age <= abort_age + 1;
    end
  end

  a_tx_abort_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      (abort_open && tx_busy) |-> (abort_age <= NVU_ABORT_BOUND))
  else $error("nvu_tx: busy %0d cycles after an abort", abort_age);

  a_tx_abort_start :
  assert property (@(posedge clk) disable iff (!rst_n) (seq_abort && seq_tx_start) |=> !tx_busy)
  else $error("nvu_tx: start taken in an abort cycle");

endmodule

bind nvu_tx nvu_tx_chk u_nvu_tx_chk (.*);

// ============================================================================
// PHR and payload source
// ============================================================================
module nvu_tx_data_chk (
    clk,
    rst_n,
    data_underrun,
    tx_buf_rd,
    data_frame,
    data_done
);

  input logic clk;
  input logic rst_n;
  input logic data_underrun;
  input logic tx_buf_rd;
  input logic data_frame;
  input logic data_done;

  a_tx_data_underrun :
  assert property (@(posedge clk) disable iff (!rst_n) !data_underrun)
  else $error("nvu_tx_data: modulator ran out of coded bits");

  a_tx_data_buf_frame :
  assert property (@(posedge clk) disable iff (!rst_n) tx_buf_rd |-> data_frame)
  else $error("nvu_tx_data: TX buffer read outside a payload frame");

  a_tx_data_done_frame :
  assert property (@(posedge clk) disable iff (!rst_n) data_done |-> data_frame)
  else $error("nvu_tx_data: data done outside a payload frame");

endmodule

bind nvu_tx_data nvu_tx_data_chk u_nvu_tx_data_chk (.*);
