// ============================================================================
// nvu_dem_chk.sv : data receiver assertions
// ============================================================================
module nvu_dem_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        seq_abort,
    input wire [ 2:0] rx_start_dly_q,
    input wire        sfd_cancel,
    input wire [ 2:0] state_q,
    input wire        go,
    input wire        flush,
    input wire        start_phr,
    input wire        start_pay,
    input wire        sfd_confirm,
    input wire [39:0] sfd_rmarker,
    input wire        sfd_rmarker_skip,
    input wire [32:0] rmarker,
    input wire [32:0] slip_bound,
    input wire        fingers_q,
    input wire        confirmed_q,
    input wire        finger_done,
    input wire        sched_busy,
    input wire        sched_late,
    input wire        frame_phr_done,
    input wire        frame_phr_ok,
    input wire        frame_pay_done,
    input wire        vit_in_valid,
    input wire        vit_in_first,
    input wire        vit_in_last,
    input wire        vit_out_valid,
    input wire        vit_out_last,
    input wire        rs_in_valid,
    input wire        rs_in_first,
    input wire        rs_out_valid,
    input wire        rs_out_last,
    input wire [ 2:0] rs_out_nerr,
    input wire        crc_valid,
    input wire        dem_phr_valid,
    input wire        dem_phr_err,
    input wire        dem_done,
    input wire        dem_pay_err,
    input wire [10:0] dem_rs_fixed,
    input wire        dem_buf_we,
    input wire [ 7:0] dem_buf_addr,
    input wire        dem_phase_valid
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_dem_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Frame bookkeeping
  // ==========================================================================
  logic        in_block;
  logic        wrote;
  logic [ 7:0] next_addr;
  logic        scanning;
  logic [ 5:0] scan_age;
  logic [10:0] rs_sum;
  logic [32:0] confirm_marker;
  logic        confirm_skip;
  logic        own_confirm;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scanning <= 1'b0;
      scan_age <= 6'd0;
    end else if (go) begin
      scanning <= 1'b1;
      scan_age <= 6'd1;
    end else if (flush || finger_done) begin
      scanning <= 1'b0;
    end else if (scanning) begin
      scan_age <= scan_age + 6'd1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_block  <= 1'b0;
      wrote     <= 1'b0;
      next_addr <= 8'd0;
    end else if (flush || go) begin
      in_block  <= 1'b0;
      wrote     <= 1'b0;
      next_addr <= 8'd0;
    end else begin
      if (vit_in_valid && vit_in_first) in_block <= 1'b1;
      if (vit_in_valid && vit_in_last) in_block <= 1'b0;
      if (dem_buf_we) begin
        wrote     <= 1'b1;
        next_addr <= dem_buf_addr + 8'd1;
      end
    end
  end

  // RMARKER and its skip bit at the confirm
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      confirm_marker <= 33'd0;
      confirm_skip   <= 1'b0;
    end else if (sfd_confirm) begin
      confirm_marker <= sfd_rmarker[39:7];
      confirm_skip   <= sfd_rmarker_skip;
    end
  end

  // Confirm of the frame that the unit runs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) own_confirm <= 1'b0;
    else if (go || flush) own_confirm <= 1'b0;
    else if (sfd_confirm && state_q != NVU_DEM_ST_IDLE) own_confirm <= 1'b1;
  end

  // Corrected RS symbols of the frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rs_sum <= 11'd0;
    else if (go) rs_sum <= 11'd0;
    else if (rs_out_valid && rs_out_last) rs_sum <= rs_sum + 11'(rs_out_nerr);
  end

  // ==========================================================================
  // Handshakes with the decoders
  // ==========================================================================
  a_vit_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) vit_in_valid |=> !vit_in_valid);

  a_vit_framed :
  assert property (@(posedge clk) disable iff (!rst_n) vit_in_valid && !vit_in_first |-> in_block);

  a_vit_first_closed :
  assert property (@(posedge clk) disable iff (!rst_n) vit_in_valid && vit_in_first |-> !in_block);

  a_vit_out_flags :
  assert property (@(posedge clk) disable iff (!rst_n) vit_out_last |-> vit_out_valid);

  a_rs_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) rs_in_valid |=> !rs_in_valid);

  a_rs_first_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rs_in_first |-> rs_in_valid);

  a_rs_idle_out :
  assert property (@(posedge clk) disable iff (!rst_n) rs_out_valid |-> state_q == NVU_DEM_ST_PAY);

  a_crc_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      crc_valid |-> state_q != NVU_DEM_ST_IDLE && state_q != NVU_DEM_ST_SCAN);

  // ==========================================================================
  // Schedule and replay
  // ==========================================================================
  a_fingers_on_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      scanning && scan_age == 6'd36 |-> finger_done);

  a_fingers_only_then :
  assert property (@(posedge clk) disable iff (!rst_n)
      finger_done |-> scanning && scan_age == 6'd36);

  a_no_late_burst :
  assert property (@(posedge clk) disable iff (!rst_n) !sched_late);

  a_pay_after_phr :
  assert property (@(posedge clk) disable iff (!rst_n) start_pay |-> !sched_busy);

  a_phr_confirm_marker :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_phr |-> rmarker == (sfd_confirm ? sfd_rmarker[39:7] : confirm_marker));

  a_phr_own_confirm :
  assert property (@(posedge clk) disable iff (!rst_n) start_phr |-> sfd_confirm || own_confirm);

  a_phr_slip_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_phr |-> slip_bound == (sfd_confirm ? sfd_rmarker[39:7] + 33'(sfd_rmarker_skip) :
                                                 confirm_marker + 33'(confirm_skip)));

  // The commit leads the confirm by a symbol less two cycles and the scan takes 36 cycles, so
  // neither can fall in the cycle of go, where the flags would miss them.
  a_no_flag_at_go :
  assert property (@(posedge clk) disable iff (!rst_n) go |-> !sfd_confirm && !finger_done);

  a_idle_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == NVU_DEM_ST_IDLE |-> !fingers_q && !confirmed_q);

  a_phr_once :
  assert property (@(posedge clk) disable iff (!rst_n) start_phr |-> state_q == NVU_DEM_ST_SCAN);

  // ==========================================================================
  // RX buffer
  // ==========================================================================
  a_buf_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) dem_buf_we |=> !dem_buf_we);

  a_buf_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      dem_buf_we |-> dem_buf_addr == (wrote ? next_addr : 8'd0));

  a_buf_payload_only :
  assert property (@(posedge clk) disable iff (!rst_n) dem_buf_we |-> state_q == NVU_DEM_ST_PAY);

  // ==========================================================================
  // Results
  // ==========================================================================
  a_phr_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(dem_phr_valid && dem_phr_err));

  a_done_after_phr :
  assert property (@(posedge clk) disable iff (!rst_n) dem_done |-> dem_phr_valid);

  a_pay_err_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) dem_pay_err |-> dem_done);

  a_rs_fixed_count :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(dem_done) |-> dem_rs_fixed == rs_sum);

  a_rs_fixed_held :
  assert property (@(posedge clk) disable iff (!rst_n) dem_done && !$rose(
      dem_done
  ) |-> $stable(
      dem_rs_fixed
  ));

  a_rs_fixed_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) !dem_done |-> dem_rs_fixed == 11'd0);

  a_phr_err_stops :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_phr_done && !frame_phr_ok |=> state_q == NVU_DEM_ST_IDLE);

  a_results_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_abort || rx_start_dly_q[2] |=> !dem_phr_valid && !dem_phr_err && !dem_done);

  a_phase_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) dem_phase_valid |=> !dem_phase_valid);

  // ==========================================================================
  // Stop conditions
  // ==========================================================================
  a_abort_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_abort |=> state_q == NVU_DEM_ST_IDLE && !dem_buf_we);

  a_cancel_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      sfd_cancel && state_q != NVU_DEM_ST_IDLE |=> state_q == NVU_DEM_ST_IDLE);

  a_done_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_pay_done |=> state_q == NVU_DEM_ST_IDLE);

  c_phr_good :
  cover property (@(posedge clk) disable iff (!rst_n) frame_phr_done && frame_phr_ok);

  c_phr_bad :
  cover property (@(posedge clk) disable iff (!rst_n) frame_phr_done && !frame_phr_ok);

  c_payload :
  cover property (@(posedge clk) disable iff (!rst_n) frame_pay_done);

endmodule

bind nvu_dem nvu_dem_chk u_nvu_dem_chk (.*);

// ============================================================================
// Soft pair queue
// ============================================================================
module nvu_dem_soft_chk (
    input wire       clk,
    input wire       rst_n,
    input wire       flush,
    input wire       push,
    input wire       pop,
    input wire [1:0] queue_n_q,
    input wire       vit_in_valid
);

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) push && !pop |-> queue_n_q != 2'd2)
  else $error("nvu_dem_soft: pair queue overflow");

  a_queue_drains :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_n_q != 2'd0 && !flush && !vit_in_valid |-> pop);

  c_queue_one :
  cover property (@(posedge clk) disable iff (!rst_n) queue_n_q == 2'd1);

  c_queue_two :
  cover property (@(posedge clk) disable iff (!rst_n) queue_n_q == 2'd2);

endmodule

bind nvu_dem_soft nvu_dem_soft_chk u_nvu_dem_soft_chk (.*);
