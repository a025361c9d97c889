// ============================================================================
// nvu_seq_chk.sv : sequencer assertions, bound to nvu_seq
// ============================================================================
module nvu_seq_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        host_cmd_tx,
    input logic        host_cmd_rx,
    input logic        host_cmd_delayed,
    input logic        host_cmd_abort,
    input logic        cfg_prf,
    input logic        cfg_code_len,
    input logic        cfg_sfd_len,
    input logic [12:0] cfg_psr,
    input logic [39:0] cfg_dx_time,
    input logic [15:0] cfg_tx_ant_dly,
    input logic [15:0] cfg_rx_ant_dly,
    input logic [ 1:0] cfg_sts_segs,
    input logic [31:0] cfg_pto,
    input logic [ 8:0] cfg_cir_peak,
    input logic [ 7:0] cfg_sts_margin,
    input logic        tx_busy,
    input logic        sfd_check_pend,
    input logic        sfd_abandon,
    input logic        fp_done,
    input logic [18:0] fp_index,
    input logic [18:0] fp_sts_index,
    input logic        fp_sts_trust,
    input logic [18:0] cfo_drift_rx,
    input logic [18:0] cfo_drift_sts,
    input logic        cfo_drift_valid,
    input logic [39:0] seq_time,
    input logic [ 3:0] seq_phase,
    input logic        seq_abort,
    input logic        seq_abandon,
    input logic        seq_cfg_load,
    input logic        seq_tx_start,
    input logic [ 2:0] seq_tx_lane,
    input logic        seq_rx_start,
    input logic [17:0] seq_evt,
    input logic        seq_res_open,
    input logic        seq_res_is_tx,
    input logic [39:0] seq_tx_ts,
    input logic [39:0] seq_rx_ts,
    input logic [39:0] seq_rmarker,
    input logic [39:0] seq_sts_ts,
    input logic        seq_ts_valid,
    input logic        seq_sts_valid,
    input logic        seq_attack,
    input logic        seq_busy,
    input logic        afe_tx_en,
    input logic        afe_rx_en
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Operation tracking
  // ==========================================================================
  logic        started;
  logic        abort_seen;
  logic        take_delayed;
  logic [39:0] take_dx;
  logic [39:0] take_span;
  logic [39:0] first_time;
  logic        abort_pending;
  int          abort_age;
  logic [39:0] cap_rmarker;
  longint      cap_rx_fp;
  longint      cap_sts_fp;
  longint      cap_ant;
  logic        cap_trust;
  logic        cap_sts_on;
  longint      cap_rx_drift;
  longint      cap_sts_drift;
  logic        fp_pending;
  logic        drift_taken;
  logic        restart_seen;
  logic        hunt_armed;
  longint      hunt_age;
  longint      hunt_pto;

  function automatic logic [39:0] shr_span(input logic prf, input logic code_len,
                                           input logic sfd_len, input logic [12:0] psr);
    logic [39:0] symbol;
    logic [39:0] count;
    symbol = (code_len ? 40'd127 : 40'd31) * (prf ? 40'd2 : 40'd4);
    count  = {27'd0, psr} + (sfd_len ? 40'd16 : 40'd8);
    return 40'd128 * count * symbol;
  endfunction

  function automatic longint drift_value(input logic [18:0] value);
    return longint'($signed(value));
  endfunction

  // Offset at 1/1024 sample, rounded half up to the time unit
  function automatic logic [39:0] stamp(input logic [39:0] rmarker, input longint offset,
                                        input longint ant);
    longint units;
    units = (offset + 4) >>> 3;
    return rmarker + 40'(units) - 40'(ant);
  endfunction

  function automatic longint magnitude(input longint value);
    return value < 0 ? -value : value;
  endfunction

  assign started = (host_cmd_tx ^ host_cmd_rx) && !host_cmd_abort && !seq_busy;
  assign abort_seen = host_cmd_abort && seq_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_delayed  <= 1'b0;
      take_dx       <= '0;
      take_span     <= '0;
      first_time    <= '0;
      abort_pending <= 1'b0;
      abort_age     <= 0;
      cap_rmarker   <= '0;
      cap_rx_fp     <= 0;
      cap_sts_fp    <= 0;
      cap_ant       <= 0;
      cap_trust     <= 1'b0;
      cap_sts_on    <= 1'b0;
      cap_rx_drift  <= 0;
      cap_sts_drift <= 0;
      fp_pending    <= 1'b0;
      drift_taken   <= 1'b0;
      restart_seen  <= 1'b0;
      hunt_armed    <= 1'b0;
      hunt_age      <= 0;
      hunt_pto      <= 0;
    end else begin
      if (started) begin
        take_delayed <= host_cmd_delayed;
        take_dx      <= cfg_dx_time;
        take_span    <= shr_span(cfg_prf, cfg_code_len, cfg_sfd_len, cfg_psr);
      end
      if (seq_tx_start) begin
        first_time <= seq_time + 40'(NVU_TX_LAT * 1024) + 40'(128 * seq_tx_lane);
      end

      // Age of the oldest abort, counted from its CTRL write
      if (!abort_pending && abort_seen) begin
        abort_pending <= 1'b1;
        abort_age     <= 2;
      end else if (abort_pending && seq_phase == NVU_PH_IDLE) begin
        abort_pending <= 1'b0;
      end else if (abort_pending) begin
        abort_age <= abort_age + 1;
      end

      // Inputs of the timestamp formula at the accepted first path
      if (fp_done && !fp_pending && seq_phase inside {NVU_PH_RX_STS, NVU_PH_RX_PHR,
                                                       NVU_PH_RX_DATA, NVU_PH_RX_END}) begin
        fp_pending <= 1'b1;
        cap_rmarker <= seq_rmarker;
        cap_rx_fp <= longint'(fp_index) - 1024 * longint'(cfg_cir_peak);
        cap_sts_fp <= longint'(fp_sts_index) - 1024 * longint'(cfg_cir_peak);
        cap_ant <= longint'(cfg_rx_ant_dly);
        cap_trust <= fp_sts_trust;
        cap_sts_on <= cfg_sts_segs != 2'd0;
      end

      // Drift terms in the first cycle from the first path on in which they are valid
      if (cfo_drift_valid && !drift_taken && (fp_pending || (fp_done && seq_phase inside {
          NVU_PH_RX_STS, NVU_PH_RX_PHR, NVU_PH_RX_DATA, NVU_PH_RX_END}))) begin
        drift_taken   <= 1'b1;
        cap_rx_drift  <= drift_value(cfo_drift_rx);
        cap_sts_drift <= drift_value(cfo_drift_sts);
      end
      if (seq_phase == NVU_PH_IDLE || seq_phase == NVU_PH_ABORT || seq_phase == NVU_PH_REARM) begin
        fp_pending  <= 1'b0;
        drift_taken <= 1'b0;
      end

      // Cycles since the first hunting cycle of the operation or of its latest re-arm. The
      // restart after an abandon does not move it.
      if (seq_abandon) restart_seen <= 1'b1;
      if (seq_rx_start && !restart_seen) begin
        hunt_armed <= 1'b1;
        hunt_age   <= 0;
        hunt_pto   <= longint'(cfg_pto);
      end else if (hunt_armed) begin
        hunt_age <= hunt_age + 1;
      end
      if (seq_rx_start) restart_seen <= 1'b0;
      if (seq_phase == NVU_PH_IDLE || seq_phase == NVU_PH_ABORT || seq_cfg_load) begin
        hunt_armed   <= 1'b0;
        restart_seen <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // System time
  // ==========================================================================
  a_time_step :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> seq_time == $past(
      seq_time
  ) + 40'd1024);

  a_time_lsb :
  assert property (@(posedge clk) disable iff (!rst_n) seq_time[9:0] == 10'd0);

  // ==========================================================================
  // Abort
  // ==========================================================================
  a_abort_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      abort_pending && seq_phase != NVU_PH_IDLE |-> abort_age < NVU_ABORT_BOUND);

  a_abort_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      abort_seen && seq_phase != NVU_PH_ABORT |-> seq_abort);

  a_abort_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_abort |-> (abort_seen && seq_phase != NVU_PH_ABORT) || seq_abandon);

  a_abort_single :
  assert property (@(posedge clk) disable iff (!rst_n) seq_abort && !seq_abandon |=> !seq_abort);

  // ==========================================================================
  // Abandon
  // ==========================================================================
  a_abandon_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_abandon |-> seq_phase == NVU_PH_REARM && afe_rx_en && seq_abort);

  a_abandon_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_abandon |-> !seq_rx_start [* NVU_ABORT_BOUND]);

  a_pto_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_phase inside {NVU_PH_RX_TRACK, NVU_PH_RX_SFD} && sfd_check_pend && !sfd_abandon |=>
      !seq_evt[NVU_EVT_PTO]);

  a_pto_hunt :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_phase == NVU_PH_RX_HUNT && hunt_armed && hunt_pto != 0 |-> hunt_age <= hunt_pto);

  a_abort_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_phase == NVU_PH_ABORT |-> !afe_tx_en && !afe_rx_en && !seq_tx_start && !seq_rx_start);

  // ==========================================================================
  // Starts
  // ==========================================================================
  a_tx_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) seq_tx_start |-> !tx_busy);

  a_tx_start_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_tx_start |-> seq_phase == NVU_PH_TX_WAIT);

  a_rx_start_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_rx_start |-> seq_phase == NVU_PH_RX_WAIT || seq_phase == NVU_PH_REARM);

  a_busy_ignored :
  assert property (@(posedge clk) disable iff (!rst_n)
      (host_cmd_tx || host_cmd_rx) && seq_busy && seq_phase != NVU_PH_TX_WAIT &&
      seq_phase != NVU_PH_RX_WAIT |=> seq_phase != NVU_PH_TX_WAIT &&
      seq_phase != NVU_PH_RX_WAIT);

  a_tx_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_tx_start && !host_cmd_abort ##1 !host_cmd_abort |=> seq_phase == NVU_PH_TX_SHR &&
      afe_tx_en && seq_res_open && seq_res_is_tx && seq_time == {first_time[39:10], 10'd0});

  a_tx_imm :
  assert property (@(posedge clk) disable iff (!rst_n)
      started && host_cmd_tx && !host_cmd_delayed ##1
      (!host_cmd_abort) [* NVU_TX_IMM_CYC - NVU_TX_LAT - 2] |=> seq_tx_start && seq_tx_lane == 3'd0);

  a_tx_delayed_edge :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_res_open && seq_res_is_tx && take_delayed |-> first_time == take_dx - take_span);

  a_tx_ts :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_res_open && seq_res_is_tx |-> seq_tx_ts == first_time + take_span + 40'(cfg_tx_ant_dly));

  a_rx_imm :
  assert property (@(posedge clk) disable iff (!rst_n)
      started && host_cmd_rx && !host_cmd_delayed ##1 !host_cmd_abort |=> seq_rx_start);

  a_rx_delayed :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_rx_start && seq_phase == NVU_PH_RX_WAIT && take_delayed |-> seq_time + 40'd1024 == {
        take_dx[39:10], 10'd0});

  // A restart after an abandon keeps PTO and FTO running, so either can fail it in the
  // cycle of its seq_rx_start, and the failure then replaces RX_HUNT
  a_rx_hunt :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_rx_start && !host_cmd_abort |=> (seq_phase == NVU_PH_RX_HUNT && afe_rx_en) ||
      ($past(seq_phase) == NVU_PH_REARM && (seq_evt[NVU_EVT_PTO] || seq_evt[NVU_EVT_FTO]) &&
       seq_phase inside {NVU_PH_IDLE, NVU_PH_REARM}));

  // ==========================================================================
  // Timestamps
  // ==========================================================================
  a_ts_rx :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_ts_valid |-> fp_pending && drift_taken &&
      seq_rx_ts == stamp(cap_rmarker, cap_rx_fp + cap_rx_drift, cap_ant) &&
      seq_sts_ts == stamp(cap_rmarker, cap_sts_fp + cap_sts_drift, cap_ant));

  a_ts_agree :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_ts_valid |-> seq_sts_valid == (cap_sts_on && cap_trust && magnitude(
      (cap_sts_fp + cap_sts_drift) - (cap_rx_fp + cap_rx_drift)) <= 64 * longint'(cfg_sts_margin)) &&
      seq_attack == (cap_sts_on && !seq_sts_valid));

  a_ts_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      $rose(drift_taken) && fp_pending |-> ##1 seq_ts_valid || !(seq_phase inside {
      NVU_PH_RX_STS, NVU_PH_RX_PHR, NVU_PH_RX_DATA, NVU_PH_RX_END}));

  // ==========================================================================
  // Phases and enables
  // ==========================================================================
  a_afe_tx_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      afe_tx_en |-> seq_phase inside {NVU_PH_TX_SHR, NVU_PH_TX_STS, NVU_PH_TX_DATA, NVU_PH_TX_END});

  a_afe_rx_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      afe_rx_en |-> seq_phase inside {NVU_PH_RX_HUNT, NVU_PH_RX_TRACK, NVU_PH_RX_SFD, NVU_PH_RX_STS,
      NVU_PH_RX_PHR, NVU_PH_RX_DATA, NVU_PH_RX_END, NVU_PH_REARM});

  a_afe_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(afe_tx_en && afe_rx_en));

  a_busy :
  assert property (@(posedge clk) disable iff (!rst_n) seq_busy == (seq_phase != NVU_PH_IDLE));

  a_phase_legal :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && seq_phase != $past(
      seq_phase
  ) |-> seq_phase == NVU_PH_ABORT || seq_phase == NVU_PH_IDLE || seq_phase == NVU_PH_REARM ||
      ($past(
      seq_phase
  ) == NVU_PH_IDLE && seq_phase inside {NVU_PH_TX_WAIT, NVU_PH_RX_WAIT}) || ($past(
      seq_phase
  ) == NVU_PH_TX_WAIT && seq_phase == NVU_PH_TX_SHR) || ($past(
      seq_phase
  ) == NVU_PH_TX_SHR && seq_phase inside {NVU_PH_TX_STS, NVU_PH_TX_DATA, NVU_PH_TX_END}) || ($past(
      seq_phase
  ) == NVU_PH_TX_STS && seq_phase inside {NVU_PH_TX_DATA, NVU_PH_TX_END}) || ($past(
      seq_phase
  ) inside {NVU_PH_RX_WAIT, NVU_PH_REARM} && seq_phase == NVU_PH_RX_HUNT) || ($past(
      seq_phase
  ) == NVU_PH_RX_HUNT && seq_phase == NVU_PH_RX_TRACK) || ($past(
      seq_phase
  ) == NVU_PH_RX_TRACK &&
      seq_phase inside {NVU_PH_RX_SFD, NVU_PH_RX_STS, NVU_PH_RX_PHR, NVU_PH_RX_END}) || ($past(
      seq_phase
  ) == NVU_PH_RX_SFD && seq_phase inside {NVU_PH_RX_STS, NVU_PH_RX_PHR, NVU_PH_RX_END}) || ($past(
      seq_phase
  ) == NVU_PH_RX_STS && seq_phase inside {NVU_PH_RX_PHR, NVU_PH_RX_END}) || ($past(
      seq_phase
  ) == NVU_PH_RX_PHR && seq_phase == NVU_PH_RX_DATA) || ($past(
      seq_phase
  ) == NVU_PH_RX_DATA && seq_phase == NVU_PH_RX_END));

  a_abort_entry :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && seq_phase == NVU_PH_ABORT && $past(
      seq_phase
  ) != NVU_PH_ABORT |-> $past(
      seq_abort
  ));

  a_idle_entry :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && seq_phase == NVU_PH_IDLE && $past(
      seq_phase
  ) == NVU_PH_TX_WAIT |-> !$past(
      seq_tx_start
  ));

endmodule

bind nvu_seq nvu_seq_chk u_nvu_seq_chk (.*);
