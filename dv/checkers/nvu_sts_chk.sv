// ============================================================================
// nvu_sts_chk.sv : STS keystream, FIFO and STS CIR assertions
// ============================================================================
module nvu_sts_chk (
    clk,
    rst_n,
    seq_phase,
    seq_abort,
    host_sts_key,
    host_sts_iv,
    tx_sts_take,
    rfe_dly_valid,
    rfe_dly_cyc,
    rfe_dly_slip,
    rfe_dly_slip_dir,
    rfe_dly_slip_lane,
    sts_cir_valid,
    sts_cir_tap,
    sts_done,
    sts_underrun,
    sts_busy,
    ks_count,
    ks_take,
    trk_busy,
    acc_clear,
    trk_first_pos,
    offset_q,
    track_valid,
    track_cyc
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_sts_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic rst_n;
  input logic [NVU_PHASE_W-1:0] seq_phase;
  input logic seq_abort;
  input logic [NVU_STS_BLOCK_W-1:0] host_sts_key;
  input logic [NVU_STS_BLOCK_W-1:0] host_sts_iv;
  input logic [1:0] tx_sts_take;
  input logic [NVU_CHAINS-1:0] rfe_dly_valid;
  input logic [NVU_CHAINS*NVU_CYC_W-1:0] rfe_dly_cyc;
  input logic [NVU_CHAINS-1:0] rfe_dly_slip;
  input logic [NVU_CHAINS-1:0] rfe_dly_slip_dir;
  input logic [NVU_CHAINS*NVU_LANE_W-1:0] rfe_dly_slip_lane;
  input logic sts_cir_valid;
  input logic [NVU_STS_TAP_W-1:0] sts_cir_tap;
  input logic sts_done;
  input logic sts_underrun;
  input logic sts_busy;
  input logic [NVU_STS_KS_CNT_W:0] ks_count;
  input logic [1:0] ks_take;
  input logic trk_busy;
  input logic acc_clear;
  input logic signed [NVU_STS_POS_W-1:0] trk_first_pos;
  input logic [7:0] offset_q;
  input logic track_valid;
  input logic [NVU_CYC_W-1:0] track_cyc;

  // ==========================================================================
  // Keystream FIFO
  // ==========================================================================
  a_no_underrun :
  assert property (@(posedge clk) disable iff (!rst_n) !sts_underrun)
  else $error("sts: keystream underrun, take %0d with %0d bits held", ks_take, ks_count);

  a_fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ks_count <= 2 * NVU_STS_BLOCK_W)
  else $error("sts: FIFO holds %0d bits", ks_count);

  a_take_tx_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tx_sts_take != 2'd0) |-> (seq_phase == NVU_PH_TX_STS) && (tx_sts_take <= 2'd2))
  else $error("sts: transmitter took %0d bits in phase %0d", tx_sts_take, seq_phase);

  a_take_one_user :
  assert property (@(posedge clk) disable iff (!rst_n) trk_busy |-> (tx_sts_take == 2'd0))
  else $error("sts: transmitter took bits while the receiver tracks");

  a_key_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sts_busy && $past(sts_busy)) |-> ($stable(host_sts_key) && $stable(host_sts_iv)))
  else $error("sts: key or IV changed while in use");

  // ==========================================================================
  // Delayed stream of both chains
  // ==========================================================================
  a_chains_agree :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rfe_dly_valid[0] == rfe_dly_valid[1]) && (rfe_dly_slip[0] == rfe_dly_slip[1]) &&
      (!rfe_dly_valid[0] ||
       (rfe_dly_cyc[NVU_CYC_W-1:0] == rfe_dly_cyc[NVU_CYC_W+:NVU_CYC_W])) &&
      (!rfe_dly_slip[0] || ((rfe_dly_slip_dir[0] == rfe_dly_slip_dir[1]) &&
       (rfe_dly_slip_lane[NVU_LANE_W-1:0] == rfe_dly_slip_lane[NVU_LANE_W+:NVU_LANE_W]))))
  else $error("sts: chains disagree on the delayed stream");

  a_track_gapless :
  assert property (@(posedge clk) disable iff (!rst_n)
      (track_valid && $past(track_valid) && $past(trk_busy) && trk_busy) |->
      (track_cyc == $past(track_cyc) + 1'b1))
  else $error("sts: delayed stream skipped a cycle while tracking");

  a_track_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      (trk_busy && $past(track_valid) && $past(trk_busy)) |-> track_valid)
  else $error("sts: delayed stream gap while tracking");

  // Tracking must start ahead of the RMARKER, so no slip after it and no window sample is lost
  a_track_early :
  assert property (@(posedge clk) disable iff (!rst_n)
      acc_clear |-> (trk_first_pos + NVU_STS_GAP + $signed(offset_q) < 0))
  else $error("sts: tracking started %0d samples after the RMARKER",
              trk_first_pos + NVU_STS_GAP + $signed(offset_q));

  // ==========================================================================
  // STS CIR stream
  // ==========================================================================
  a_stream_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      $rose(sts_cir_valid) |-> (sts_cir_tap == '0))
  else $error("sts: stream starts at tap %0d", sts_cir_tap);

  a_stream_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sts_cir_valid && (sts_cir_tap != '1) && !seq_abort) |=>
      (sts_cir_valid || seq_phase == NVU_PH_IDLE || seq_phase == NVU_PH_ABORT ||
       seq_phase == NVU_PH_REARM) && (!sts_cir_valid || sts_cir_tap == $past(sts_cir_tap) + 1'b1))
  else $error("sts: stream out of order after tap %0d", $past(sts_cir_tap));

  a_done_after_stream :
  assert property (@(posedge clk) disable iff (!rst_n)
      sts_done |-> ($past(sts_cir_valid) && ($past(sts_cir_tap) == '1) && !sts_cir_valid))
  else $error("sts: sts_done without a complete stream");

  a_done_phase :
  assert property (@(posedge clk) disable iff (!rst_n) sts_done |-> (seq_phase == NVU_PH_RX_STS))
  else $error("sts: sts_done in phase %0d", seq_phase);

  // ==========================================================================
  // Abort
  // ==========================================================================
  a_abort_idle :
  assert property (@(posedge clk) disable iff (!rst_n) seq_abort |=> !sts_busy)
  else $error("sts: busy in the cycle after an abort");

endmodule

bind nvu_sts nvu_sts_chk u_sts_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .seq_phase        (seq_phase),
    .seq_abort        (seq_abort),
    .host_sts_key     (host_sts_key),
    .host_sts_iv      (host_sts_iv),
    .tx_sts_take      (tx_sts_take),
    .rfe_dly_valid    (rfe_dly_valid),
    .rfe_dly_cyc      (rfe_dly_cyc),
    .rfe_dly_slip     (rfe_dly_slip),
    .rfe_dly_slip_dir (rfe_dly_slip_dir),
    .rfe_dly_slip_lane(rfe_dly_slip_lane),
    .sts_cir_valid    (sts_cir_valid),
    .sts_cir_tap      (sts_cir_tap),
    .sts_done         (sts_done),
    .sts_underrun     (sts_underrun),
    .sts_busy         (sts_busy),
    .ks_count         (ks_count),
    .ks_take          (ks_take),
    .trk_busy         (trk_busy),
    .acc_clear        (acc_clear),
    .trk_first_pos    (trk_first_pos),
    .offset_q         (offset_q),
    .track_valid      (rfe_dly_valid[0]),
    .track_cyc        (rfe_dly_cyc[NVU_CYC_W-1:0])
);

// ============================================================================
// Slip boundary of the STS positions
// ============================================================================
module nvu_sts_track_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        sfd_confirm,
    input wire [39:0] sfd_rmarker,
    input wire        sfd_rmarker_skip,
    input wire [ 2:0] state_q,
    input wire        first_q,
    input wire [ 2:0] seg_q,
    input wire        in_valid,
    input wire [29:0] in_cyc,
    input wire        in_slip,
    input wire [ 2:0] in_slip_lane,
    input wire        slip_take
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_sts_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // B as the unit samples it, NVU_STS_RM_WAIT cycles after the confirm
  logic [NVU_STS_RM_WAIT-1:0] confirm_dly;
  logic [               32:0] bound;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      confirm_dly <= '0;
      bound       <= 33'd0;
    end else begin
      confirm_dly <= {confirm_dly[NVU_STS_RM_WAIT-2:0], sfd_confirm};
      if (confirm_dly[NVU_STS_RM_WAIT-1]) bound <= sfd_rmarker[39:7] + 33'(sfd_rmarker_skip);
    end
  end

  wire [32:0] slip_lead = {in_cyc, in_slip_lane} - bound;
  wire        after_bound = !slip_lead[32] && slip_lead != 33'd0;

  a_slip_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == NVU_STS_ST_TRACK && !first_q && in_valid && in_slip && seg_q == 3'd0 |->
      slip_take == after_bound)
  else $error("sts: slip at sample %0d taken %0d against the boundary %0d",
              {in_cyc, in_slip_lane}, slip_take, bound);

endmodule

bind nvu_sts_track nvu_sts_track_chk u_sts_track_chk (.*);
