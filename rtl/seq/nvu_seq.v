// ============================================================================
// nvu_seq.v : frame sequencer and system time
// ============================================================================
module nvu_seq (
    clk,
    rst_n,
    host_cmd_tx,
    host_cmd_rx,
    host_cmd_delayed,
    host_cmd_abort,
    cfg_prf,
    cfg_code_len,
    cfg_sfd_len,
    cfg_sts_segs,
    cfg_payload,
    cfg_rate,
    cfg_rearm,
    cfg_psr,
    cfg_dx_time,
    cfg_tx_ant_dly,
    cfg_rx_ant_dly,
    cfg_pto,
    cfg_sfdto,
    cfg_fto,
    cfg_cir_peak,
    cfg_sts_margin,
    tx_busy,
    tx_done,
    acq_detect,
    acq_peak_time,
    sfd_commit,
    sfd_confirm,
    sfd_cancel,
    sfd_check_pend,
    sfd_check_pass,
    sfd_abandon,
    sfd_rmarker,
    cir_idle,
    cir_dsp_done,
    fp_done,
    fp_index,
    fp_sts_index,
    fp_sts_trust,
    sts_done,
    dem_phr_valid,
    dem_phr_err,
    dem_done,
    dem_pay_err,
    cfo_slip,
    cfo_slip_dir,
    cfo_slip_lane,
    cfo_drift_rx,
    cfo_drift_sts,
    cfo_drift_valid,
    seq_time,
    seq_phase,
    seq_abort,
    seq_abandon,
    seq_cfg_load,
    seq_tx_start,
    seq_tx_lane,
    seq_rx_start,
    seq_rx_on,
    seq_frame_end,
    seq_evt,
    seq_res_open,
    seq_res_is_tx,
    seq_res_failed,
    seq_tx_ts,
    seq_rx_ts,
    seq_rmarker,
    seq_sts_ts,
    seq_ts_valid,
    seq_sts_valid,
    seq_attack,
    seq_busy,
    afe_tx_en,
    afe_rx_en
);

  // Shared constants, most of them used by other units
  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_regs.vh"
  `include "nvu_seq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;

  // Host commands
  input wire host_cmd_tx;
  input wire host_cmd_rx;
  input wire host_cmd_delayed;
  input wire host_cmd_abort;

  // Active set
  input wire cfg_prf;
  input wire cfg_code_len;
  input wire cfg_sfd_len;
  input wire [NVU_STSSEG_W-1:0] cfg_sts_segs;
  input wire cfg_payload;
  input wire cfg_rearm;
  input wire [NVU_PSR_W-1:0] cfg_psr;
  // DX_TIME bits [6:0] read as zero in the register
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [NVU_TIME_W-1:0] cfg_dx_time;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [NVU_ANT_DLY_W-1:0] cfg_tx_ant_dly;
  input wire [NVU_ANT_DLY_W-1:0] cfg_rx_ant_dly;
  input wire [NVU_TIMEOUT_W-1:0] cfg_pto;
  input wire [NVU_TIMEOUT_W-1:0] cfg_sfdto;
  input wire [NVU_TIMEOUT_W-1:0] cfg_fto;
  input wire [NVU_TAP_W-1:0] cfg_cir_peak;
  input wire [NVU_STS_MARGIN_W-1:0] cfg_sts_margin;

  // Unit status
  input wire tx_done;
  input wire acq_detect;
  input wire sfd_commit;
  input wire sfd_confirm;
  input wire sfd_cancel;
  input wire sfd_check_pass;
  input wire sfd_abandon;
  input wire [NVU_TIME_W-1:0] sfd_rmarker;
  input wire cir_idle;
  input wire fp_done;
  input wire [NVU_TS_IDX_W-1:0] fp_index;
  input wire [NVU_TS_IDX_W-1:0] fp_sts_index;
  input wire fp_sts_trust;
  input wire sts_done;
  input wire dem_phr_valid;
  input wire dem_phr_err;
  input wire dem_done;
  input wire dem_pay_err;
  input wire [NVU_TS_DRIFT_W-1:0] cfo_drift_rx;
  input wire [NVU_TS_DRIFT_W-1:0] cfo_drift_sts;
  input wire cfo_drift_valid;

  // Interface signals with no sequencer logic behind them, read by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  input wire cfg_rate;
  input wire tx_busy;
  input wire [NVU_TIME_W-1:0] acq_peak_time;
  input wire cir_dsp_done;
  input wire sfd_check_pend;
  input wire cfo_slip;
  input wire cfo_slip_dir;
  input wire [NVU_LANE_W-1:0] cfo_slip_lane;
  /* verilator lint_on UNUSEDSIGNAL */

  // Broadcast and host outputs
  output wire [NVU_TIME_W-1:0] seq_time;
  output wire [NVU_PHASE_W-1:0] seq_phase;
  output wire seq_abort;
  output reg seq_abandon;
  output reg seq_cfg_load;
  output reg seq_tx_start;
  output reg [NVU_LANE_W-1:0] seq_tx_lane;
  output reg seq_rx_start;
  output reg seq_rx_on;
  output reg seq_frame_end;
  output wire [NVU_EVT_W-1:0] seq_evt;
  output reg seq_res_open;
  output reg seq_res_is_tx;
  output reg seq_res_failed;
  output reg [NVU_TIME_W-1:0] seq_tx_ts;
  output wire [NVU_TIME_W-1:0] seq_rx_ts;
  output reg [NVU_TIME_W-1:0] seq_rmarker;
  output wire [NVU_TIME_W-1:0] seq_sts_ts;
  output wire seq_ts_valid;
  output wire seq_sts_valid;
  output wire seq_attack;
  output wire seq_busy;
  output reg afe_tx_en;
  output reg afe_rx_en;

  // ==========================================================================
  // System time
  // ==========================================================================
  reg [NVU_CYC_W-1:0] cyc_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cyc_q <= {NVU_CYC_W{1'b0}};
    end else begin
      cyc_q <= cyc_q + 1'b1;
    end
  end

  assign seq_time = {cyc_q, {NVU_CYC_LSB{1'b0}}};

  // ==========================================================================
  // Command decode
  // ==========================================================================
  reg [NVU_PHASE_W-1:0] phase_q;
  reg [NVU_SEQ_STEP_W-1:0] step_q;

  wire idle = (phase_q == NVU_PH_IDLE);
  wire aborting = (phase_q == NVU_PH_ABORT);
  wire abort_take = host_cmd_abort & ~idle & ~aborting;
  wire start_ok = idle & ~host_cmd_abort & ~(host_cmd_tx & host_cmd_rx);
  wire tx_take = start_ok & host_cmd_tx;
  wire rx_take = start_ok & host_cmd_rx;

  assign seq_abort = abort_take | seq_abandon;
  assign seq_phase = phase_q;
  assign seq_busy  = ~idle;

  // ==========================================================================
  // Schedule arithmetic
  // ==========================================================================
  // The symbol length is 2^a - 2^b samples, so the SHR span is two shifts and
  // a subtract of the symbol count. Times are held in samples here.
  reg [NVU_SEQ_SYMS_W-1:0] syms_q;
  reg [NVU_SEQ_SPAN_W-1:0] span_q;
  reg [NVU_SMPT_W-1:0] base_q;
  reg [NVU_SMPT_W-1:0] first_q;
  reg [NVU_SMPT_W-1:0] marker_q;
  reg [NVU_CYC_W-1:0] sts_end_q;
  reg [NVU_CYC_W-1:0] cmd_cyc_q;
  reg [NVU_CYC_W-1:0] lead_q;
  reg [NVU_CYC_W-1:0] mark_q;
  reg delayed_q;
  reg is_tx_q;

  wire [NVU_SEQ_SYMS_W-1:0] sfd_syms = cfg_sfd_len ? 13'd16 : 13'd8;
  wire [3:0] shift_hi = {2'b0, cfg_code_len, 1'b0} + {3'b0, ~cfg_prf} + 4'd6;
  wire [3:0] shift_lo = {3'b0, ~cfg_prf} + 4'd1;
  wire [NVU_SEQ_SPAN_W-1:0] syms_ext = {{(NVU_SEQ_SPAN_W - NVU_SEQ_SYMS_W) {1'b0}}, syms_q};
  wire [NVU_SEQ_SPAN_W-1:0] span_next = (syms_ext << shift_hi) - (syms_ext << shift_lo);
  wire [NVU_SMPT_W-1:0] span_ext = {{(NVU_SMPT_W - NVU_SEQ_SPAN_W) {1'b0}}, span_q};

  reg [NVU_CYC_W-1:0] sts_span;

  always @(*) begin
    case (cfg_sts_segs)
      NVU_STS_ONE:  sts_span = NVU_SEQ_STS_SPAN1[NVU_CYC_W-1:0];
      NVU_STS_TWO:  sts_span = NVU_SEQ_STS_SPAN2[NVU_CYC_W-1:0];
      NVU_STS_FOUR: sts_span = NVU_SEQ_STS_SPAN4[NVU_CYC_W-1:0];
      default:      sts_span = {NVU_CYC_W{1'b0}};
    endcase
  end

  wire [NVU_CYC_W-1:0] dx_cyc = cfg_dx_time[NVU_TIME_W-1:NVU_CYC_LSB];
  wire [NVU_CYC_W-1:0] first_cyc = first_q[NVU_SMPT_W-1:NVU_LANE_W];
  wire [NVU_CYC_W-1:0] marker_cyc = marker_q[NVU_SMPT_W-1:NVU_LANE_W];
  wire [NVU_CYC_W-1:0] tx_imm_lead = NVU_SEQ_TX_IMM_LEAD[NVU_CYC_W-1:0];
  wire [NVU_CYC_W-1:0] rx_imm_lead = NVU_SEQ_RX_IMM_LEAD[NVU_CYC_W-1:0];
  wire [NVU_CYC_W-1:0] imm_cyc = cyc_q + (host_cmd_tx ? tx_imm_lead : rx_imm_lead);
  wire [NVU_CYC_W-1:0] rx_fire = NVU_SEQ_RX_FIRE[NVU_CYC_W-1:0];
  wire [NVU_CYC_W-1:0] rx_mark = (host_cmd_delayed ? dx_cyc : imm_cyc) - rx_fire;
  wire [NVU_CYC_W-1:0] tx_fire = NVU_SEQ_TX_FIRE[NVU_CYC_W-1:0];
  wire [NVU_SMPT_W-1:0] imm_smp = {imm_cyc, {NVU_LANE_W{1'b0}}};
  wire [NVU_SMPT_W-1:0] tx_base = host_cmd_delayed ? cfg_dx_time[NVU_TIME_W-1:NVU_SUB_W] : imm_smp;

  // Late check, lead counted from the command pulse
  wire [NVU_CYC_W-1:0] tx_min_lead = NVU_SEQ_TX_MIN_LEAD[NVU_CYC_W-1:0];
  wire [NVU_CYC_W-1:0] rx_min_lead = NVU_SEQ_RX_MIN_LEAD[NVU_CYC_W-1:0];
  wire [NVU_CYC_W-1:0] max_lead = NVU_SEQ_MAX_LEAD[NVU_CYC_W-1:0];
  wire [NVU_CYC_W-1:0] min_lead = is_tx_q ? tx_min_lead : rx_min_lead;
  wire late = delayed_q & ((lead_q < min_lead) | (lead_q > max_lead));
  wire mark_hit = (cyc_q == mark_q);
  wire [NVU_TIME_W-1:0] tx_ant_ext = {{(NVU_TIME_W - NVU_ANT_DLY_W) {1'b0}}, cfg_tx_ant_dly};

  // ==========================================================================
  // Timeouts
  // ==========================================================================
  reg [NVU_TIMEOUT_W-1:0] pto_cnt_q;
  reg pto_arm_q;
  reg pto_late_q;
  reg [NVU_TIMEOUT_W-1:0] sfd_cnt_q;
  reg sfd_arm_q;
  reg [NVU_TIMEOUT_W-1:0] frame_cnt_q;
  reg frame_arm_q;

  wire pto_exp = pto_arm_q & (pto_cnt_q == {NVU_TIMEOUT_W{1'b0}});
  wire pto_hit = pto_exp | pto_late_q;
  wire sfd_exp = sfd_arm_q & (sfd_cnt_q == {NVU_TIMEOUT_W{1'b0}});
  wire frame_exp = frame_arm_q & (frame_cnt_q == {NVU_TIMEOUT_W{1'b0}});

  // ==========================================================================
  // Detection check and abandon
  // ==========================================================================
  reg checked_q;
  reg restart_q;
  reg [NVU_SEQ_HOLD_W-1:0] hold_q;

  wire tracking = (phase_q == NVU_PH_RX_TRACK) | (phase_q == NVU_PH_RX_SFD);
  wire abandon_req = tracking & sfd_abandon & ~sfd_confirm & ~checked_q & ~sfd_check_pass;

  // ==========================================================================
  // Frame state
  // ==========================================================================
  reg [NVU_SEQ_ABORT_CNT_W-1:0] abort_cnt_q;
  reg [NVU_EVT_W-1:0] evt_q;
  reg set_open_q;
  reg fp_seen_q;
  reg ts_done_q;

  wire ts_valid_raw;
  wire rx_tail = (phase_q == NVU_PH_RX_STS) | (phase_q == NVU_PH_RX_PHR) |
                 (phase_q == NVU_PH_RX_DATA) | (phase_q == NVU_PH_RX_END);
  wire fp_take = rx_tail & fp_done & ~fp_seen_q & ~abort_take;

  // Next field after the RMARKER and after the STS
  wire [NVU_PHASE_W-1:0] tx_after_shr = (cfg_sts_segs != NVU_STS_NONE) ? NVU_PH_TX_STS :
                                         cfg_payload ? NVU_PH_TX_DATA : NVU_PH_TX_END;
  wire [NVU_PHASE_W-1:0] tx_after_sts = cfg_payload ? NVU_PH_TX_DATA : NVU_PH_TX_END;
  wire [NVU_PHASE_W-1:0] rx_after_sfd = (cfg_sts_segs != NVU_STS_NONE) ? NVU_PH_RX_STS :
                                         cfg_payload ? NVU_PH_RX_PHR : NVU_PH_RX_END;
  wire [NVU_PHASE_W-1:0] rx_after_sts = cfg_payload ? NVU_PH_RX_PHR : NVU_PH_RX_END;

  // Receive failure, one event bit or none
  reg [NVU_EVT_W-1:0] fail_evt;

  always @(*) begin
    fail_evt = {NVU_EVT_W{1'b0}};
    case (phase_q)
      NVU_PH_RX_HUNT: begin
        if (frame_exp) fail_evt[NVU_EVT_FTO] = 1'b1;
        else if (!acq_detect && pto_hit) fail_evt[NVU_EVT_PTO] = 1'b1;
      end
      NVU_PH_RX_TRACK, NVU_PH_RX_SFD: begin
        if (frame_exp) fail_evt[NVU_EVT_FTO] = 1'b1;
        else if (sfd_cancel) fail_evt[NVU_EVT_SFD_FAIL] = 1'b1;
        else if (!sfd_confirm && sfd_exp) fail_evt[NVU_EVT_SFDTO] = 1'b1;
        else if (abandon_req && pto_hit) fail_evt[NVU_EVT_PTO] = 1'b1;
      end
      NVU_PH_REARM: begin
        if (restart_q && frame_exp) fail_evt[NVU_EVT_FTO] = 1'b1;
        else if (restart_q && pto_hit) fail_evt[NVU_EVT_PTO] = 1'b1;
      end
      NVU_PH_RX_STS, NVU_PH_RX_DATA: begin
        if (frame_exp) fail_evt[NVU_EVT_FTO] = 1'b1;
      end
      NVU_PH_RX_PHR: begin
        if (frame_exp) fail_evt[NVU_EVT_FTO] = 1'b1;
        else if (dem_phr_err) fail_evt[NVU_EVT_PHR_ERR] = 1'b1;
      end
      NVU_PH_RX_END: begin
        if (frame_exp && !ts_done_q) fail_evt[NVU_EVT_FTO] = 1'b1;
      end
      default: fail_evt = {NVU_EVT_W{1'b0}};
    endcase
  end

  wire fail = |fail_evt;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q        <= NVU_PH_IDLE;
      step_q         <= NVU_SEQ_STEP_SPAN;
      abort_cnt_q    <= {NVU_SEQ_ABORT_CNT_W{1'b0}};
      syms_q         <= {NVU_SEQ_SYMS_W{1'b0}};
      span_q         <= {NVU_SEQ_SPAN_W{1'b0}};
      base_q         <= {NVU_SMPT_W{1'b0}};
      first_q        <= {NVU_SMPT_W{1'b0}};
      marker_q       <= {NVU_SMPT_W{1'b0}};
      sts_end_q      <= {NVU_CYC_W{1'b0}};
      cmd_cyc_q      <= {NVU_CYC_W{1'b0}};
      lead_q         <= {NVU_CYC_W{1'b0}};
      mark_q         <= {NVU_CYC_W{1'b0}};
      delayed_q      <= 1'b0;
      is_tx_q        <= 1'b0;
      pto_cnt_q      <= {NVU_TIMEOUT_W{1'b0}};
      pto_arm_q      <= 1'b0;
      pto_late_q     <= 1'b0;
      sfd_cnt_q      <= {NVU_TIMEOUT_W{1'b0}};
      sfd_arm_q      <= 1'b0;
      frame_cnt_q    <= {NVU_TIMEOUT_W{1'b0}};
      frame_arm_q    <= 1'b0;
      checked_q      <= 1'b0;
      restart_q      <= 1'b0;
      hold_q         <= {NVU_SEQ_HOLD_W{1'b0}};
      evt_q          <= {NVU_EVT_W{1'b0}};
      set_open_q     <= 1'b0;
      fp_seen_q      <= 1'b0;
      ts_done_q      <= 1'b0;
      seq_abandon    <= 1'b0;
      seq_cfg_load   <= 1'b0;
      seq_tx_start   <= 1'b0;
      seq_tx_lane    <= {NVU_LANE_W{1'b0}};
      seq_rx_start   <= 1'b0;
      seq_rx_on      <= 1'b0;
      seq_frame_end  <= 1'b0;
      seq_res_open   <= 1'b0;
      seq_res_is_tx  <= 1'b0;
      seq_res_failed <= 1'b0;
      seq_tx_ts      <= {NVU_TIME_W{1'b0}};
      seq_rmarker    <= {NVU_TIME_W{1'b0}};
      afe_tx_en      <= 1'b0;
      afe_rx_en      <= 1'b0;
    end else begin

      // Pulses
      evt_q          <= {NVU_EVT_W{1'b0}};
      seq_abandon    <= 1'b0;
      seq_cfg_load   <= 1'b0;
      seq_tx_start   <= 1'b0;
      seq_rx_start   <= 1'b0;
      seq_frame_end  <= 1'b0;
      seq_res_open   <= 1'b0;
      seq_res_failed <= 1'b0;

      // Timeout counters
      if (pto_cnt_q != {NVU_TIMEOUT_W{1'b0}}) pto_cnt_q <= pto_cnt_q - 1'b1;
      if (sfd_cnt_q != {NVU_TIMEOUT_W{1'b0}}) sfd_cnt_q <= sfd_cnt_q - 1'b1;
      if (frame_cnt_q != {NVU_TIMEOUT_W{1'b0}}) frame_cnt_q <= frame_cnt_q - 1'b1;
      if (hold_q != {NVU_SEQ_HOLD_W{1'b0}}) hold_q <= hold_q - 1'b1;

      // PTO expiry, latched until a passed check. A pass outside tracking belongs to no
      // detection and is ignored.
      if (pto_exp) pto_arm_q <= 1'b0;
      if (tracking && sfd_check_pass) begin
        pto_late_q <= 1'b0;
        checked_q  <= 1'b1;
      end else if (pto_exp) begin
        pto_late_q <= 1'b1;
      end

      // First path and timestamps
      if (fp_take) fp_seen_q <= 1'b1;
      if (ts_valid_raw) ts_done_q <= 1'b1;

      if (abort_take) begin

        // Abort, overrides every other action
        phase_q     <= NVU_PH_ABORT;
        abort_cnt_q <= NVU_SEQ_ABORT_LAST[NVU_SEQ_ABORT_CNT_W-1:0];
        evt_q       <= {NVU_EVT_W{1'b0}};
        pto_arm_q   <= 1'b0;
        pto_late_q  <= 1'b0;
        sfd_arm_q   <= 1'b0;
        frame_arm_q <= 1'b0;
        restart_q   <= 1'b0;
        fp_seen_q   <= 1'b0;
        ts_done_q   <= 1'b0;
        seq_rx_on   <= 1'b0;
        afe_tx_en   <= 1'b0;
        afe_rx_en   <= 1'b0;

      end else if (fail) begin

        // Receive failure, then idle or re-arm
        evt_q          <= fail_evt;
        seq_res_open   <= ~set_open_q;
        seq_res_is_tx  <= 1'b0;
        seq_res_failed <= 1'b1;
        seq_frame_end  <= 1'b1;
        pto_arm_q      <= 1'b0;
        pto_late_q     <= 1'b0;
        sfd_arm_q      <= 1'b0;
        frame_arm_q    <= 1'b0;
        restart_q      <= 1'b0;
        fp_seen_q      <= 1'b0;
        ts_done_q      <= 1'b0;
        if (cfg_rearm) begin
          phase_q              <= NVU_PH_REARM;
          step_q               <= NVU_SEQ_STEP_LOAD;
          seq_cfg_load         <= 1'b1;
          evt_q[NVU_EVT_REARM] <= 1'b1;
        end else begin
          phase_q   <= NVU_PH_IDLE;
          seq_rx_on <= 1'b0;
          afe_rx_en <= 1'b0;
        end

      end else begin
        case (phase_q)

          // ------------------------------------------------------------------
          // Idle, command accept
          // ------------------------------------------------------------------
          NVU_PH_IDLE: begin
            cmd_cyc_q  <= cyc_q;
            delayed_q  <= host_cmd_delayed;
            is_tx_q    <= host_cmd_tx;
            set_open_q <= 1'b0;
            if (tx_take) begin
              phase_q <= NVU_PH_TX_WAIT;
              step_q  <= NVU_SEQ_STEP_SPAN;
              syms_q  <= cfg_psr + sfd_syms;
              base_q  <= tx_base;
            end else if (rx_take) begin
              phase_q <= NVU_PH_RX_WAIT;
              step_q  <= NVU_SEQ_STEP_CHECK;
              lead_q  <= dx_cyc - cyc_q;
              mark_q  <= rx_mark;
            end
          end

          // ------------------------------------------------------------------
          // Transmit schedule
          // ------------------------------------------------------------------
          NVU_PH_TX_WAIT: begin
            case (step_q)
              NVU_SEQ_STEP_SPAN: begin
                span_q <= span_next;
                step_q <= NVU_SEQ_STEP_EDGE;
              end
              NVU_SEQ_STEP_EDGE: begin
                first_q  <= delayed_q ? base_q - span_ext : base_q;
                marker_q <= delayed_q ? base_q : base_q + span_ext;
                step_q   <= NVU_SEQ_STEP_STAMP;
              end
              NVU_SEQ_STEP_STAMP: begin
                seq_tx_ts <= {marker_q, {NVU_SUB_W{1'b0}}} + tx_ant_ext;
                sts_end_q <= marker_cyc + sts_span;
                lead_q    <= first_cyc - cmd_cyc_q;
                mark_q    <= first_cyc - tx_fire;
                step_q    <= NVU_SEQ_STEP_CHECK;
              end
              NVU_SEQ_STEP_CHECK, NVU_SEQ_STEP_ARMED: begin
                if (step_q == NVU_SEQ_STEP_CHECK && late) begin
                  phase_q             <= NVU_PH_IDLE;
                  evt_q[NVU_EVT_LATE] <= 1'b1;
                end else if (mark_hit) begin
                  seq_tx_start <= 1'b1;
                  seq_tx_lane  <= first_q[NVU_LANE_W-1:0];
                  mark_q       <= first_cyc - 1'b1;
                  step_q       <= NVU_SEQ_STEP_FIRED;
                end else begin
                  step_q <= NVU_SEQ_STEP_ARMED;
                end
              end
              default: begin
                if (mark_hit) begin
                  phase_q       <= NVU_PH_TX_SHR;
                  mark_q        <= marker_cyc - 1'b1;
                  afe_tx_en     <= 1'b1;
                  seq_res_open  <= 1'b1;
                  seq_res_is_tx <= 1'b1;
                  set_open_q    <= 1'b1;
                end
              end
            endcase
          end

          // ------------------------------------------------------------------
          // Transmit fields
          // ------------------------------------------------------------------
          NVU_PH_TX_SHR, NVU_PH_TX_STS, NVU_PH_TX_DATA, NVU_PH_TX_END: begin
            if (tx_done) begin
              phase_q                <= NVU_PH_IDLE;
              afe_tx_en              <= 1'b0;
              seq_frame_end          <= 1'b1;
              evt_q[NVU_EVT_TX_DONE] <= 1'b1;
            end else if (mark_hit && phase_q == NVU_PH_TX_SHR) begin
              phase_q <= tx_after_shr;
              mark_q  <= sts_end_q - 1'b1;
            end else if (mark_hit && phase_q == NVU_PH_TX_STS) begin
              phase_q <= tx_after_sts;
            end
          end

          // ------------------------------------------------------------------
          // Receive schedule
          // ------------------------------------------------------------------
          NVU_PH_RX_WAIT: begin
            if (step_q == NVU_SEQ_STEP_CHECK && late) begin
              phase_q             <= NVU_PH_IDLE;
              evt_q[NVU_EVT_LATE] <= 1'b1;
            end else if (step_q == NVU_SEQ_STEP_FIRED) begin
              phase_q     <= NVU_PH_RX_HUNT;
              seq_rx_on   <= 1'b1;
              afe_rx_en   <= 1'b1;
              pto_cnt_q   <= cfg_pto;
              pto_arm_q   <= (cfg_pto != {NVU_TIMEOUT_W{1'b0}});
              pto_late_q  <= 1'b0;
              frame_cnt_q <= cfg_fto;
              frame_arm_q <= (cfg_fto != {NVU_TIMEOUT_W{1'b0}});
            end else if (mark_hit) begin
              seq_rx_start <= 1'b1;
              step_q       <= NVU_SEQ_STEP_FIRED;
            end else begin
              step_q <= NVU_SEQ_STEP_ARMED;
            end
          end

          // The restart after an abandon keeps PTO and FTO from the first arm
          NVU_PH_REARM: begin
            if (step_q == NVU_SEQ_STEP_FIRED) begin
              phase_q    <= NVU_PH_RX_HUNT;
              set_open_q <= 1'b0;
              restart_q  <= 1'b0;
              if (!restart_q) begin
                pto_cnt_q   <= cfg_pto;
                pto_arm_q   <= (cfg_pto != {NVU_TIMEOUT_W{1'b0}});
                pto_late_q  <= 1'b0;
                frame_cnt_q <= cfg_fto;
                frame_arm_q <= (cfg_fto != {NVU_TIMEOUT_W{1'b0}});
              end
            end else if (step_q == NVU_SEQ_STEP_LOAD) begin
              step_q <= NVU_SEQ_STEP_CIR;
            end else if (cir_idle && hold_q == {NVU_SEQ_HOLD_W{1'b0}}) begin
              seq_rx_start <= 1'b1;
              step_q       <= NVU_SEQ_STEP_FIRED;
            end
          end

          // ------------------------------------------------------------------
          // Receive fields
          // ------------------------------------------------------------------
          NVU_PH_RX_HUNT: begin
            if (acq_detect) begin
              phase_q               <= NVU_PH_RX_TRACK;
              evt_q[NVU_EVT_DETECT] <= 1'b1;
              sfd_cnt_q             <= cfg_sfdto - 1'b1;
              sfd_arm_q             <= (cfg_sfdto != {NVU_TIMEOUT_W{1'b0}});
              checked_q             <= 1'b0;
            end
          end

          NVU_PH_RX_TRACK, NVU_PH_RX_SFD: begin
            if (sfd_confirm) begin
              phase_q            <= rx_after_sfd;
              sfd_arm_q          <= 1'b0;
              seq_rmarker        <= sfd_rmarker;
              seq_res_open       <= 1'b1;
              seq_res_is_tx      <= 1'b0;
              set_open_q         <= 1'b1;
              evt_q[NVU_EVT_SFD] <= 1'b1;
            end else if (abandon_req) begin
              phase_q     <= NVU_PH_REARM;
              step_q      <= NVU_SEQ_STEP_CIR;
              hold_q      <= NVU_SEQ_HOLD_LAST[NVU_SEQ_HOLD_W-1:0];
              restart_q   <= 1'b1;
              sfd_arm_q   <= 1'b0;
              seq_abandon <= 1'b1;
            end else if (sfd_commit) begin
              phase_q <= NVU_PH_RX_SFD;
            end
          end

          NVU_PH_RX_STS: begin
            if (sts_done) phase_q <= rx_after_sts;
          end

          NVU_PH_RX_PHR: begin
            if (dem_phr_valid) phase_q <= NVU_PH_RX_DATA;
          end

          NVU_PH_RX_DATA: begin
            evt_q[NVU_EVT_PAY_ERR] <= dem_pay_err;
            if (dem_done) phase_q <= NVU_PH_RX_END;
          end

          NVU_PH_RX_END: begin
            if (ts_done_q) begin
              phase_q                <= NVU_PH_IDLE;
              fp_seen_q              <= 1'b0;
              ts_done_q              <= 1'b0;
              pto_arm_q              <= 1'b0;
              pto_late_q             <= 1'b0;
              frame_arm_q            <= 1'b0;
              seq_rx_on              <= 1'b0;
              afe_rx_en              <= 1'b0;
              seq_frame_end          <= 1'b1;
              evt_q[NVU_EVT_RX_DONE] <= 1'b1;
            end
          end

          // ------------------------------------------------------------------
          // Abort
          // ------------------------------------------------------------------
          NVU_PH_ABORT: begin
            if (abort_cnt_q == {NVU_SEQ_ABORT_CNT_W{1'b0}}) begin
              phase_q                <= NVU_PH_IDLE;
              seq_frame_end          <= 1'b1;
              evt_q[NVU_EVT_ABORTED] <= 1'b1;
            end else begin
              abort_cnt_q <= abort_cnt_q - 1'b1;
            end
          end

        endcase
      end
    end
  end

  // ==========================================================================
  // Timestamp assembly
  // ==========================================================================
  wire ts_kill = abort_take | fail;

  wire ts_sts_on = (cfg_sts_segs != NVU_STS_NONE);

  nvu_seq_ts u_ts (
      .clk            (clk),
      .rst_n          (rst_n),
      .ts_take        (fp_take),
      .ts_kill        (ts_kill),
      .ts_rmarker     (seq_rmarker),
      .ts_sts_on      (ts_sts_on),
      .cfg_cir_peak   (cfg_cir_peak),
      .cfg_rx_ant_dly (cfg_rx_ant_dly),
      .cfg_sts_margin (cfg_sts_margin),
      .fp_index       (fp_index),
      .fp_sts_index   (fp_sts_index),
      .fp_sts_trust   (fp_sts_trust),
      .cfo_drift_rx   (cfo_drift_rx),
      .cfo_drift_sts  (cfo_drift_sts),
      .cfo_drift_valid(cfo_drift_valid),
      .ts_rx          (seq_rx_ts),
      .ts_sts         (seq_sts_ts),
      .ts_sts_valid   (seq_sts_valid),
      .ts_attack      (seq_attack),
      .ts_valid       (ts_valid_raw)
  );

  assign seq_ts_valid = ts_valid_raw;

  // TS_READY and ATTACK come straight from the assembly
  wire [NVU_EVT_W-1:0] ts_evt;

  assign ts_evt = ({{(NVU_EVT_W - 1) {1'b0}}, seq_ts_valid} << NVU_EVT_TS_READY) |
                  ({{(NVU_EVT_W - 1) {1'b0}}, seq_ts_valid & seq_attack} << NVU_EVT_ATTACK);
  assign seq_evt = evt_q | ts_evt;

endmodule
