// ============================================================================
// nvu_sfd_chk.sv : SFD unit assertions
// ============================================================================
module nvu_sfd_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        seq_abort,
    input wire        seek_go,
    input wire [32:0] seek_peak,
    input wire [ 8:0] sym_len,
    input wire        sfd_active,
    input wire        win_track,
    input wire        win_step,
    input wire [32:0] next_start,
    input wire        slip_evt,
    input wire        slip_dir,
    input wire        chunk_valid,
    input wire [ 1:0] chunk_idx,
    input wire        rec_push,
    input wire        rec_pop,
    input wire [ 5:0] rec_level,
    input wire        sfd_acc_start,
    input wire        sfd_acc_freeze,
    input wire        sfd_acc_resume,
    input wire        sfd_commit,
    input wire        sfd_confirm,
    input wire        sfd_cancel
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_sfd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Frame bookkeeping
  // ==========================================================================
  reg started;
  reg committed;
  reg verdict;
  reg frozen;
  reg first_win;
  reg [32:0] expect_start;
  integer slips_seen;
  longint deviation;
  wire signed [32:0] start_diff = next_start - expect_start;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started      <= 1'b0;
      committed    <= 1'b0;
      verdict      <= 1'b0;
      frozen       <= 1'b0;
      first_win    <= 1'b1;
      expect_start <= 33'd0;
      slips_seen   <= 0;
    end else if (seek_go || seq_abort) begin
      started    <= 1'b0;
      committed  <= 1'b0;
      verdict    <= 1'b0;
      frozen     <= 1'b0;
      first_win  <= 1'b1;
      slips_seen <= 0;
    end else begin
      if (sfd_acc_start) started <= 1'b1;
      if (sfd_commit) committed <= 1'b1;
      if (sfd_confirm || sfd_cancel) verdict <= 1'b1;
      if (sfd_acc_freeze) frozen <= 1'b1;
      if (sfd_acc_resume) frozen <= 1'b0;
      if (slip_evt) slips_seen <= slips_seen + ((slip_dir == NVU_SLIP_SKIP) ? -1 : 1);
      if (win_step) begin
        first_win    <= 1'b0;
        expect_start <= (first_win ? next_start : expect_start) + {24'd0, sym_len};
      end
    end
  end

  // Window start against the grid of the coarse peak, counting received slips
  always @(*) begin
    deviation = longint'(start_diff) - longint'(slips_seen);
  end

  // ==========================================================================
  // Frame verdicts
  // ==========================================================================
  a_confirm_after_commit :
  assert property (@(posedge clk) disable iff (!rst_n) sfd_confirm |-> committed)
  else $error("sfd: confirm without commit");

  a_one_verdict :
  assert property (@(posedge clk) disable iff (!rst_n) (sfd_confirm || sfd_cancel) |-> !verdict && !(sfd_confirm && sfd_cancel))
  else $error("sfd: second verdict in one frame");

  a_one_commit :
  assert property (@(posedge clk) disable iff (!rst_n) sfd_commit |-> !committed && !verdict)
  else $error("sfd: second commit in one frame");

  a_one_start :
  assert property (@(posedge clk) disable iff (!rst_n) sfd_acc_start |-> !started)
  else $error("sfd: second accumulation start in one frame");

  // ==========================================================================
  // CIR commands
  // ==========================================================================
  a_freeze_order :
  assert property (@(posedge clk) disable iff (!rst_n) sfd_acc_freeze |-> started && !frozen && !sfd_acc_resume)
  else $error("sfd: freeze out of order");

  a_resume_order :
  assert property (@(posedge clk) disable iff (!rst_n) sfd_acc_resume |-> started && frozen)
  else $error("sfd: resume without a freeze");

  // ==========================================================================
  // Window position
  // ==========================================================================
  a_chunk_seq :
  assert property (@(posedge clk) disable iff (!rst_n) (chunk_valid && chunk_idx != 2'd0) |-> $past(
      chunk_valid
  ) && ($past(
      chunk_idx
  ) == chunk_idx - 2'd1))
  else $error("sfd: window chunks out of sequence");

  a_window_step :
  assert property (@(posedge clk) disable iff (!rst_n) (win_step && !first_win) |-> (deviation >= -1) && (deviation <= 1))
  else $error("sfd: window start off its symbol grid");

  a_window_drift :
  assert property (@(posedge clk) disable iff (!rst_n)
    (win_step && first_win) |-> ((next_start + NVU_SFD_PRE - seek_peak) % {24'd0, sym_len} <= 33'd1) ||
                                ((next_start + NVU_SFD_PRE - seek_peak) % {24'd0, sym_len} == {24'd0, sym_len} - 33'd1))
  else $error("sfd: first window not at the coarse peak");

  // ==========================================================================
  // Abort and record
  // ==========================================================================
  a_abort_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_abort |=> !sfd_active && !win_track && !sfd_acc_start && !sfd_acc_freeze && !sfd_acc_resume &&
                  !sfd_commit && !sfd_confirm && !sfd_cancel)
  else $error("sfd: not idle after abort");

  a_record_fifo :
  assert property (@(posedge clk) disable iff (!rst_n) rec_pop |-> rec_level != 6'd0)
  else $error("sfd: CIR symbol record read while empty");

  a_record_room :
  assert property (@(posedge clk) disable iff (!rst_n) rec_push |-> rec_level != 6'd32)
  else $error("sfd: CIR symbol record written while full");

endmodule

bind nvu_sfd nvu_sfd_chk u_sfd_chk (.*);
