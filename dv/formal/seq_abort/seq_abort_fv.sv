// ============================================================================
// seq_abort_fv.sv : abort-to-idle bound, formal wrapper
// ============================================================================
module seq_abort_fv (
    input wire        clk,
    input wire        rst_n,
    input wire        host_cmd_tx,
    input wire        host_cmd_rx,
    input wire        host_cmd_delayed,
    input wire        host_cmd_abort,
    input wire        cfg_prf,
    input wire        cfg_code_len,
    input wire        cfg_sfd_len,
    input wire [ 1:0] cfg_sts_segs,
    input wire        cfg_payload,
    input wire        cfg_rate,
    input wire        cfg_rearm,
    input wire [12:0] cfg_psr,
    input wire [39:0] cfg_dx_time,
    input wire [15:0] cfg_tx_ant_dly,
    input wire [15:0] cfg_rx_ant_dly,
    input wire [31:0] cfg_pto,
    input wire [31:0] cfg_sfdto,
    input wire [31:0] cfg_fto,
    input wire [ 8:0] cfg_cir_peak,
    input wire [ 7:0] cfg_sts_margin,
    input wire        tx_busy,
    input wire        tx_done,
    input wire        acq_detect,
    input wire [39:0] acq_peak_time,
    input wire        sfd_commit,
    input wire        sfd_confirm,
    input wire        sfd_cancel,
    input wire        sfd_check_pend,
    input wire        sfd_check_pass,
    input wire        sfd_abandon,
    input wire [39:0] sfd_rmarker,
    input wire        cir_idle,
    input wire        cir_dsp_done,
    input wire        fp_done,
    input wire [18:0] fp_index,
    input wire [18:0] fp_sts_index,
    input wire        fp_sts_trust,
    input wire        sts_done,
    input wire        dem_phr_valid,
    input wire        dem_phr_err,
    input wire        dem_done,
    input wire        dem_pay_err,
    input wire        cfo_slip,
    input wire        cfo_slip_dir,
    input wire [ 2:0] cfo_slip_lane,
    input wire [18:0] cfo_drift_rx,
    input wire [18:0] cfo_drift_sts,
    input wire        cfo_drift_valid
);

  `include "nvu_params.vh"

  wire [39:0] seq_time;
  wire [ 3:0] seq_phase;
  wire        seq_abort;
  wire        seq_abandon;
  wire        seq_cfg_load;
  wire        seq_tx_start;
  wire [ 2:0] seq_tx_lane;
  wire        seq_rx_start;
  wire        seq_rx_on;
  wire        seq_frame_end;
  wire [17:0] seq_evt;
  wire        seq_res_open;
  wire        seq_res_is_tx;
  wire        seq_res_failed;
  wire [39:0] seq_tx_ts;
  wire [39:0] seq_rx_ts;
  wire [39:0] seq_rmarker;
  wire [39:0] seq_sts_ts;
  wire        seq_ts_valid;
  wire        seq_sts_valid;
  wire        seq_attack;
  wire        seq_busy;
  wire        afe_tx_en;
  wire        afe_rx_en;

  nvu_seq u_seq (
      .clk             (clk),
      .rst_n           (rst_n),
      .host_cmd_tx     (host_cmd_tx),
      .host_cmd_rx     (host_cmd_rx),
      .host_cmd_delayed(host_cmd_delayed),
      .host_cmd_abort  (host_cmd_abort),
      .cfg_prf         (cfg_prf),
      .cfg_code_len    (cfg_code_len),
      .cfg_sfd_len     (cfg_sfd_len),
      .cfg_sts_segs    (cfg_sts_segs),
      .cfg_payload     (cfg_payload),
      .cfg_rate        (cfg_rate),
      .cfg_rearm       (cfg_rearm),
      .cfg_psr         (cfg_psr),
      .cfg_dx_time     (cfg_dx_time),
      .cfg_tx_ant_dly  (cfg_tx_ant_dly),
      .cfg_rx_ant_dly  (cfg_rx_ant_dly),
      .cfg_pto         (cfg_pto),
      .cfg_sfdto       (cfg_sfdto),
      .cfg_fto         (cfg_fto),
      .cfg_cir_peak    (cfg_cir_peak),
      .cfg_sts_margin  (cfg_sts_margin),
      .tx_busy         (tx_busy),
      .tx_done         (tx_done),
      .acq_detect      (acq_detect),
      .acq_peak_time   (acq_peak_time),
      .sfd_commit      (sfd_commit),
      .sfd_confirm     (sfd_confirm),
      .sfd_cancel      (sfd_cancel),
      .sfd_check_pend  (sfd_check_pend),
      .sfd_check_pass  (sfd_check_pass),
      .sfd_abandon     (sfd_abandon),
      .sfd_rmarker     (sfd_rmarker),
      .cir_idle        (cir_idle),
      .cir_dsp_done    (cir_dsp_done),
      .fp_done         (fp_done),
      .fp_index        (fp_index),
      .fp_sts_index    (fp_sts_index),
      .fp_sts_trust    (fp_sts_trust),
      .sts_done        (sts_done),
      .dem_phr_valid   (dem_phr_valid),
      .dem_phr_err     (dem_phr_err),
      .dem_done        (dem_done),
      .dem_pay_err     (dem_pay_err),
      .cfo_slip        (cfo_slip),
      .cfo_slip_dir    (cfo_slip_dir),
      .cfo_slip_lane   (cfo_slip_lane),
      .cfo_drift_rx    (cfo_drift_rx),
      .cfo_drift_sts   (cfo_drift_sts),
      .cfo_drift_valid (cfo_drift_valid),
      .seq_time        (seq_time),
      .seq_phase       (seq_phase),
      .seq_abort       (seq_abort),
      .seq_abandon     (seq_abandon),
      .seq_cfg_load    (seq_cfg_load),
      .seq_tx_start    (seq_tx_start),
      .seq_tx_lane     (seq_tx_lane),
      .seq_rx_start    (seq_rx_start),
      .seq_rx_on       (seq_rx_on),
      .seq_frame_end   (seq_frame_end),
      .seq_evt         (seq_evt),
      .seq_res_open    (seq_res_open),
      .seq_res_is_tx   (seq_res_is_tx),
      .seq_res_failed  (seq_res_failed),
      .seq_tx_ts       (seq_tx_ts),
      .seq_rx_ts       (seq_rx_ts),
      .seq_rmarker     (seq_rmarker),
      .seq_sts_ts      (seq_sts_ts),
      .seq_ts_valid    (seq_ts_valid),
      .seq_sts_valid   (seq_sts_valid),
      .seq_attack      (seq_attack),
      .seq_busy        (seq_busy),
      .afe_tx_en       (afe_tx_en),
      .afe_rx_en       (afe_rx_en)
  );

  // ==========================================================================
  // Start from reset
  // ==========================================================================
  reg started_q = 1'b0;

  always @(posedge clk) begin
    started_q <= 1'b1;
    if (!started_q) assume (!rst_n);
  end

  // ==========================================================================
  // Age of the oldest abort, counted from its CTRL write
  // ==========================================================================
  // The command pulse is one cycle after the CTRL write, so the age is 2 in
  // the first cycle after the pulse.
  reg       pending_q;
  reg [3:0] age_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
      age_q     <= 4'd0;
    end else if (!pending_q && host_cmd_abort && seq_busy) begin
      pending_q <= 1'b1;
      age_q     <= 4'd2;
    end else if (pending_q && seq_phase == NVU_PH_IDLE) begin
      pending_q <= 1'b0;
    end else if (pending_q && age_q != 4'hF) begin
      age_q <= age_q + 1'b1;
    end
  end

  // ==========================================================================
  // Abandon and restart
  // ==========================================================================
  // Cycles since the abandon, and whether the restart has issued its hunt start yet
  reg       restart_q;
  reg [3:0] restart_age_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_q     <= 1'b0;
      restart_age_q <= 4'd0;
    end else if (seq_abandon) begin
      restart_q     <= 1'b1;
      restart_age_q <= 4'd1;
    end else if (seq_rx_start || seq_phase != NVU_PH_REARM) begin
      restart_q <= 1'b0;
    end else if (restart_age_q != 4'hF) begin
      restart_age_q <= restart_age_q + 1'b1;
    end
  end

  // ==========================================================================
  // Hunting against the preamble timeout
  // ==========================================================================
  // The wrapper counts PTO down from H0, the first hunting cycle of the operation or of its
  // latest re-arm, which the restart after an abandon does not move. A count that mirrors the
  // sequencer's own keeps the proof's invariant an equality.
  reg       hunt_armed_q;
  reg       hunt_restart_q;
  reg       hunt_on_q;
  reg [2:0] hunt_left_q;
  reg       hunt_late_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hunt_armed_q   <= 1'b0;
      hunt_restart_q <= 1'b0;
      hunt_on_q      <= 1'b0;
      hunt_left_q    <= 3'd0;
      hunt_late_q    <= 1'b0;
    end else if (seq_phase == NVU_PH_IDLE || seq_phase == NVU_PH_ABORT || seq_cfg_load) begin
      hunt_armed_q   <= 1'b0;
      hunt_restart_q <= 1'b0;
      hunt_on_q      <= 1'b0;
      hunt_late_q    <= 1'b0;
    end else begin
      if (seq_abandon) hunt_restart_q <= 1'b1;
      if (seq_rx_start) hunt_restart_q <= 1'b0;
      if (seq_rx_start && !hunt_restart_q) begin
        hunt_armed_q <= 1'b1;
        hunt_on_q    <= cfg_pto[2:0] != 3'd0;
        hunt_left_q  <= cfg_pto[2:0];
        hunt_late_q  <= 1'b0;
      end else if (hunt_armed_q && hunt_left_q != 3'd0) begin
        hunt_left_q <= hunt_left_q - 1'b1;
      end else if (hunt_armed_q && hunt_on_q) begin
        hunt_late_q <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
`ifdef SEQ_PTO_TASK
  // PTO below 8 keeps the proof short, and the logic is the same at every width
  always @(posedge clk) begin
    assume (cfg_pto[31:3] == 29'd0);
    if (started_q && rst_n) begin
      assert (!(seq_phase == NVU_PH_RX_HUNT && hunt_late_q));
    end
  end
`else
  always @(posedge clk) begin
    if (started_q && rst_n) begin
      assert (!pending_q || seq_phase == NVU_PH_IDLE || age_q < NVU_ABORT_BOUND);
      assert (!(host_cmd_abort && seq_busy && seq_phase != NVU_PH_ABORT) || seq_abort);
      assert (!seq_abort || (host_cmd_abort && seq_busy && seq_phase != NVU_PH_ABORT) ||
              seq_abandon);
      assert (seq_phase != NVU_PH_ABORT || (!afe_tx_en && !afe_rx_en));
      assert (!seq_abandon || (seq_phase == NVU_PH_REARM && afe_rx_en));
      assert (!(seq_rx_start && (seq_abandon || (restart_q && restart_age_q < NVU_ABORT_BOUND))));
      cover (pending_q && age_q == 4'd5 && seq_phase == NVU_PH_ABORT);
      cover (pending_q && seq_phase == NVU_PH_ABORT && $past(seq_phase) == NVU_PH_TX_SHR);
      cover (pending_q && seq_phase == NVU_PH_ABORT && $past(seq_phase) == NVU_PH_REARM);
      cover (seq_abandon && host_cmd_abort);
      cover (restart_q && restart_age_q == 4'd4 && host_cmd_abort);
      cover (restart_q && restart_age_q == 4'd8 && seq_rx_start && host_cmd_abort);
      cover (seq_phase == NVU_PH_RX_HUNT && $past(seq_phase) == NVU_PH_REARM && $past(restart_q));
    end
  end
`endif

endmodule
