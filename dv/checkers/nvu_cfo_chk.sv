// ============================================================================
// nvu_cfo_chk.sv : offset tracker assertions
// ============================================================================
module nvu_cfo_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        seq_abort,
    input wire        seq_rx_start,
    input wire [23:0] cfg_nco_init,
    input wire        hold,
    input wire        frame_go,
    input wire        go_idle,
    input wire        restart,
    input wire        res_ref_load,
    input wire        active,
    input wire        slip_en,
    input wire        ref_seen_q,
    input wire        loop_coarse_load,
    input wire        cfo_nco_load,
    input wire [23:0] cfo_nco_word,
    input wire        cfo_coarse_done,
    input wire        cfo_slip,
    input wire        cfo_slip_dir,
    input wire [ 2:0] cfo_slip_lane,
    input wire [15:0] cfo_slip_cnt,
    input wire        cfo_res_valid,
    input wire [ 7:0] cfo_res_span,
    input wire [ 7:0] cfo_span_sts,
    input wire        sfd_confirm,
    input wire [33:0] res_lead,
    input wire [ 7:0] slip_hold,
    input wire        div_go,
    input wire        div_busy,
    input wire        width_go,
    input wire        width_busy,
    input wire        width_done,
    input wire        width_sts,
    input wire        seq_frame_end,
    input wire [ 3:0] seq_phase,
    input wire        fit_done,
    input wire        fit_take,
    input wire        wt_done,
    input wire [20:0] wt_cnt,
    input wire [19:0] pre_cnt,
    input wire [39:0] sfd_rmarker,
    input wire        sfd_rmarker_skip,
    input wire        mark_take,
    input wire [15:0] mark_slips
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_cfo_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Frame bookkeeping
  // ==========================================================================
  int slip_gap;
  int load_age;
  bit coarse_seen;
  bit confirm_seen;
  bit fit_seen;
  bit last_late;
  bit back_inside;
  bit slipped;
  bit restart_wait;

  // R - C doubled, so the band edge is one sample and the margin 1/8 sample
  localparam longint BAND = 64'sd1 << 27;
  localparam longint MARGIN = longint'(NVU_CFO_MARGIN) << 21;
  wire signed [33:0] lead = res_lead;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slip_gap     <= NVU_SLIP_MIN_CYC;
      load_age     <= 0;
      coarse_seen  <= 1'b0;
      confirm_seen <= 1'b0;
      fit_seen     <= 1'b0;
      slipped      <= 1'b0;
      back_inside  <= 1'b0;
      last_late    <= 1'b0;
      restart_wait <= 1'b0;
    end else begin
      if (frame_go || go_idle || res_ref_load) restart_wait <= 1'b0;
      else if (restart) restart_wait <= 1'b1;
      if (cfo_slip) slip_gap <= 1;
      else if (slip_gap < NVU_SLIP_MIN_CYC) slip_gap <= slip_gap + 1;
      if (frame_go || go_idle) begin
        coarse_seen  <= 1'b0;
        confirm_seen <= 1'b0;
        fit_seen     <= 1'b0;
        slipped      <= 1'b0;
        back_inside  <= 1'b0;
      end else begin
        if (fit_take) fit_seen <= 1'b1;
        if (loop_coarse_load) begin
          coarse_seen <= 1'b1;
          load_age    <= 1;
        end else begin
          load_age <= load_age + 1;
        end
        if (sfd_confirm) confirm_seen <= 1'b1;
      end
    end
  end

  // After a slip the residual must come back inside the band by the margin
  // before a slip the other way, unless it went past the band and the margin.
  always @(posedge clk) begin
    if (cfo_slip) begin
      slipped     <= 1'b1;
      last_late   <= (cfo_slip_dir == NVU_SLIP_REPEAT);
      back_inside <= 1'b0;
    end else if (last_late && lead >= MARGIN - BAND) begin
      back_inside <= 1'b1;
    end else if (!last_late && lead <= BAND - MARGIN) begin
      back_inside <= 1'b1;
    end
  end

  // ==========================================================================
  // Slips
  // ==========================================================================
  a_slip_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) cfo_slip |-> slip_gap >= NVU_SLIP_MIN_CYC)
  else $error("cfo: slips %0d cycles apart", slip_gap);

  a_slip_window :
  assert property (@(posedge clk) disable iff (!rst_n) cfo_slip |-> $past(
      active && !go_idle && slip_en
  ))
  else $error("cfo: slip outside its window");

  a_slip_lane :
  assert property (@(posedge clk) disable iff (!rst_n) cfo_slip |-> cfo_slip_lane == 3'd0)
  else $error("cfo: slip lane not zero");

  a_slip_count :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      frame_go || restart
  ) |-> (cfo_slip ? (cfo_slip_cnt == $past(
      cfo_slip_cnt
  ) + ((cfo_slip_dir == NVU_SLIP_SKIP) ? 16'hFFFF : 16'h0001) || cfo_slip_cnt == 16'h7FFF ||
      cfo_slip_cnt == 16'h8000) : cfo_slip_cnt == $past(
      cfo_slip_cnt
  )))
  else $error("cfo: slip count does not follow the slips");

  // A restart clears the count and holds slips off until the next capture
  a_restart_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) cfo_slip |-> !$past(restart || restart_wait))
  else $error("cfo: slip after a restart before the next capture");

  a_restart_count :
  assert property (@(posedge clk) disable iff (!rst_n) $past(restart) |-> cfo_slip_cnt == 16'd0)
  else $error("cfo: slip count not cleared by a restart");

  a_slip_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
    (cfo_slip && slipped && !$past(frame_go) && (cfo_slip_dir == NVU_SLIP_REPEAT) == !last_late) |->
      $past(back_inside) || (last_late ? $past(lead) <= -BAND - MARGIN : $past(lead) >= BAND + MARGIN))
  else $error("cfo: slip pair without the residual back inside the band");

  a_residual_band :
  assert property (@(posedge clk) disable iff (!rst_n)
    (active && !go_idle && ref_seen_q && slip_en && slip_hold == 8'd0 && $past(slip_hold) == 8'd0 &&
     $past(ref_seen_q && slip_en) && !$past(cfo_slip)) |->
      (lead < BAND + MARGIN + 64'sd4194304) && (lead > -BAND - MARGIN - 64'sd4194304))
  else $error("cfo: residual %0d outside the band and margin", lead);

  // ==========================================================================
  // NCO word
  // ==========================================================================
  a_nco_start :
  assert property (@(posedge clk) disable iff (!rst_n) seq_rx_start |-> cfo_nco_load && cfo_nco_word == cfg_nco_init)
  else $error("cfo: start does not load NCO_INIT");

  a_nco_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !cfo_nco_load |-> $stable(cfo_nco_word))
  else $error("cfo: NCO word changed without a load");

  a_coarse_order :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      cfo_coarse_done
  ) |-> hold || (coarse_seen && load_age == NVU_CFO_SETTLE_CYC))
  else $error("cfo: coarse done without its load, or %0d cycles after it", load_age);

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    (cfo_nco_load && !seq_rx_start) || cfo_slip |-> $past(
      active && !go_idle
  ))
  else $error("cfo: load or slip from an idle unit");

  a_abort_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_abort |=> !active && !cfo_coarse_done && !cfo_slip)
  else $error("cfo: not idle after abort");

  // ==========================================================================
  // Reports
  // ==========================================================================
  a_div_busy :
  assert property (@(posedge clk) disable iff (!rst_n) div_go |-> !div_busy)
  else $error("cfo: divider started while busy");

  a_mean_order :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(cfo_res_valid) |-> confirm_seen)
  else $error("cfo: mean residual without a confirmed SFD");

  // A SKIP at the RMARKER's own sample starts at lane 0, so the moved RMARKER lies on lane 7
  // and the SKIP reaches K in the cycle after the capture
  a_mark_skip_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
    mark_take && sfd_rmarker_skip |-> sfd_rmarker[9:7] == 3'd7)
  else $error("cfo: skip bit with the RMARKER on lane %0d", sfd_rmarker[9:7]);

  a_mark_skip_next :
  assert property (@(posedge clk) disable iff (!rst_n)
    mark_take && sfd_rmarker_skip |=> mark_slips == $past(mark_slips) - 16'd1)
  else $error("cfo: no SKIP in the cycle after an RMARKER with the skip bit");

  // A timeout can end the frame before the accumulations are over
  a_fit_at_end :
  assert property (@(posedge clk) disable iff (!rst_n) seq_frame_end && $past(
      seq_phase
  ) == NVU_PH_RX_END && active && confirm_seen && fit_seen |-> fit_done)
  else $error("cfo: frame ended before the offset fit");

  a_width_busy :
  assert property (@(posedge clk) disable iff (!rst_n) width_go |-> !width_busy)
  else $error("cfo: width engine started while busy");

  a_width_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    $changed(cfo_res_span) || $changed(cfo_span_sts) |->
      $past(frame_go || restart) ||
      ($past(width_done && !width_sts) && $stable(cfo_span_sts)) ||
      ($past(width_done && width_sts) && $stable(cfo_res_span)))
  else $error("cfo: smear width changed outside a write of the width engine");

  // Weights remove at most two cycles per accumulated cycle of the last symbols
  a_weight_count :
  assert property (@(posedge clk) disable iff (!rst_n) wt_done |->
      ($signed(wt_cnt) <= $signed({1'b0, pre_cnt})) &&
      ($signed(wt_cnt) >= $signed({1'b0, pre_cnt}) - 2 * NVU_SFD_MAX * 66))
  else $error("cfo: weighted count %0d against %0d cycles", $signed(wt_cnt), pre_cnt);

endmodule

bind nvu_cfo nvu_cfo_chk u_cfo_chk (
    .*,
    .res_lead (u_drift.res_lead),
    .slip_hold(u_drift.hold_q),
    .div_go   (u_res.div_go),
    .div_busy (u_res.mean_busy),
    .width_go  (u_res.width_go),
    .width_busy(u_res.width_busy),
    .width_done(u_res.width_done),
    .width_sts (u_res.width_sts_q),
    .wt_done  (u_res.wt_done_q),
    .wt_cnt   (u_res.wt_cnt_q),
    .pre_cnt  (u_res.pre_cnt_q),
    .mark_take (u_res.res_mark_take),
    .mark_slips(u_time.slips_q)
);

// ============================================================================
// Offset fit
// ============================================================================
module nvu_cfo_fit_chk (
    input wire         clk,
    input wire         rst_n,
    input wire         fit_begin,
    input wire         fit_active,
    input wire         fit_flush,
    input wire         fit_wait,
    input wire         cfo_res_valid,
    input wire         fit_take,
    input wire         cfo_nco_load,
    input wire         fit_done,
    input wire         fit_valid,
    input wire         fit_load,
    input wire [  2:0] state_q,
    input wire [  4:0] use_q,
    input wire         early_q,
    input wire [  2:0] fifo_cnt_q,
    input wire         close_seen_q,
    input wire [ 72:0] den_q,
    input wire [ 97:0] rem_q,
    input wire [103:0] div_q
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_cfo_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [2:0] ST_OPEN = 3'd0;
  localparam [2:0] ST_UPDATE = 3'd1;
  localparam [2:0] ST_FINISH = 3'd2;
  localparam [2:0] ST_DIVIDE = 3'd3;
  localparam [2:0] ST_DONE = 3'd6;
  localparam integer FINISH_MAX = 56;

  int finish_age;
  int close_age;
  int fit_loads;
  int early_count;
  logic [2:0] state_last;

  wire finish_entry = (state_q == ST_FINISH) && (state_last != ST_FINISH);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      finish_age  <= 0;
      close_age   <= 0;
      fit_loads   <= 0;
      early_count <= 0;
      state_last  <= ST_OPEN;
    end else begin
      state_last  <= state_q;
      fit_loads   <= (fit_begin || fit_flush) ? 0 : fit_loads + int'(fit_load);
      early_count <= (fit_begin || fit_flush) ? 0 : early_count + int'(finish_entry && early_q);
      finish_age <= (state_q == ST_OPEN || state_q == ST_UPDATE || fit_begin || fit_flush) ? 0 :
          fit_done ? finish_age : finish_age + 1;
      close_age <= (!close_seen_q || fit_begin || fit_flush) ? 0 : close_age + 1;
    end
  end

  a_fit_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) fit_take && !fit_flush |-> state_q == ST_OPEN)
  else $error("cfo fit: update while the previous one is added or after the close");

  a_fit_fifo :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfo_nco_load && fit_active && !fit_begin |-> fifo_cnt_q < 3'(NVU_CFO_FIT_FIFO))
  else $error("cfo fit: NCO load of a running frame with the lag queue full");

  // The preamble finish comes once, in a frame with STS, after the mean residual
  a_fit_close :
  assert property (@(posedge clk) disable iff (!rst_n) finish_entry |-> early_q ?
      (fit_wait && $past(cfo_res_valid) && early_count == 0) :
      (close_seen_q && (!fit_wait || close_age >= NVU_CFO_FIT_WAIT)))
  else $error("cfo fit: finish %0d cycles after the accumulations", close_age);

  a_fit_load :
  assert property (@(posedge clk) disable iff (!rst_n) fit_load |->
      state_q == ST_DONE && use_q == NVU_CFO_OP_NONE && $signed(den_q) > 0 &&
      fit_loads < (fit_wait ? 2 : 1))
  else $error("cfo fit: fit load without a finished slope, or load %0d of the frame", fit_loads + 1);

  a_fit_divisor :
  assert property (@(posedge clk) disable iff (!rst_n) state_q == ST_DIVIDE |-> den_q != 73'd0)
  else $error("cfo fit: division by zero");

  a_fit_remainder :
  assert property (@(posedge clk) disable iff (!rst_n)
    state_q == ST_DIVIDE |-> {6'd0, rem_q} < {div_q[102:0], 1'b0})
  else $error("cfo fit: quotient digit above one");

  a_fit_latency :
  assert property (@(posedge clk) disable iff (!rst_n) finish_age <= FINISH_MAX)
  else $error("cfo fit: result %0d cycles after the close", finish_age);

  a_fit_valid :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      fit_valid
  ) |-> $past(
      state_q
  ) != ST_OPEN)
  else $error("cfo fit: result without the finishing steps");

endmodule

bind nvu_cfo_fit nvu_cfo_fit_chk u_cfo_fit_chk (.*);

// ============================================================================
// Drift terms
// ============================================================================
module nvu_cfo_term_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        term_begin,
    input wire        term_flush,
    input wire        fit_done,
    input wire        time_mark_seen,
    input wire        start,
    input wire [18:0] cfo_drift_rx,
    input wire [18:0] cfo_drift_sts,
    input wire        cfo_drift_valid,
    input wire [ 2:0] state_q,
    input wire [ 4:0] step_q,
    input wire        div_none_q,
    input wire [20:0] div_n_q,
    input wire [20:0] div_rem_q
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_cfo_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [2:0] ST_MUL = 3'd1;
  localparam [2:0] ST_LOAD = 3'd2;
  localparam [2:0] ST_DIV = 3'd3;
  localparam [4:0] DIV_LAST = 5'(NVU_CFO_DRIFT_STEPS - 1);

  bit ready_seen;
  int term_age;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_seen <= 1'b0;
      term_age   <= 0;
    end else begin
      if (term_begin) ready_seen <= 1'b0;
      else if (fit_done && time_mark_seen) ready_seen <= 1'b1;
      term_age <= (term_begin || term_flush || cfo_drift_valid) ? 0 :
          (start || term_age != 0) ? term_age + 1 : 0;
    end
  end

  a_drift_order :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(cfo_drift_valid) |-> ready_seen)
  else $error("cfo term: drift terms before the fit and the RMARKER residual");

  a_drift_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    (term_age <= NVU_CFO_DRIFT_LAT) && (!$rose(cfo_drift_valid) || term_age == 48 || term_age == 1))
  else $error("cfo term: drift terms %0d cycles after the start", term_age);

  a_drift_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    cfo_drift_valid && !term_begin |=> $stable(cfo_drift_rx) && $stable(cfo_drift_sts))
  else $error("cfo term: drift term changed while valid");

  a_drift_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    state_q == ST_LOAD |-> $past(state_q) == ST_MUL ||
    ($past(state_q) == ST_DIV && $past(step_q) == DIV_LAST))
  else $error("cfo term: divider loaded while busy");

  a_drift_remainder :
  assert property (@(posedge clk) disable iff (!rst_n)
    state_q == ST_DIV && !div_none_q |-> div_rem_q < div_n_q)
  else $error("cfo term: divider remainder %0d against %0d", div_rem_q, div_n_q);

endmodule

bind nvu_cfo_term nvu_cfo_term_chk u_cfo_term_chk (.*);
