// ============================================================================
// nvu_top.v : NVU-1 ranging baseband top level
// ============================================================================
module nvu_top (
    clk,
    rst_n,
    paddr,
    psel,
    penable,
    pwrite,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
    irq,
    adc_i,
    adc_q,
    afe_gain,
    afe_rx_en,
    afe_tx_en,
    tx_pulse
);

  // Shared constants, most of them used inside the units
  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_regs.vh"
  `include "nvu_host_defs.vh"
  `include "nvu_fp_defs.vh"
  `include "nvu_rfe_defs.vh"
  `include "nvu_acq_defs.vh"
  `include "nvu_sfd_defs.vh"
  `include "nvu_cfo_defs.vh"
  `include "nvu_sts_defs.vh"
  `include "nvu_dem_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ChainSmpW = NVU_LANES * NVU_SMP_W;
  localparam integer ChainAdcW = NVU_LANES * NVU_ADC_W;

  input wire clk;
  input wire rst_n;
  input wire [NVU_APB_AW-1:0] paddr;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [NVU_APB_DW-1:0] pwdata;
  input wire [3:0] pstrb;
  input wire [2:0] pprot;
  output wire [NVU_APB_DW-1:0] prdata;
  output wire pready;
  output wire pslverr;
  output wire irq;
  input wire [NVU_CHAINS*ChainAdcW-1:0] adc_i;
  input wire [NVU_CHAINS*ChainAdcW-1:0] adc_q;
  output wire [NVU_CHAINS*NVU_GAIN_W-1:0] afe_gain;
  output wire afe_rx_en;
  output wire afe_tx_en;
  output wire [NVU_LANES*NVU_PULSE_W-1:0] tx_pulse;

  // ==========================================================================
  // Reset
  // ==========================================================================
  wire rst_sync_n;

  nvu_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // ==========================================================================
  // Nets
  // ==========================================================================

  // Host commands and active set
  wire                                   host_cmd_tx;
  wire                                   host_cmd_rx;
  wire                                   host_cmd_delayed;
  wire                                   host_cmd_abort;
  wire                                   host_pub_en;
  wire                                   cfg_prf;
  wire                                   cfg_code_len;
  wire                                   cfg_sfd_len;
  wire [               NVU_STSSEG_W-1:0] cfg_sts_segs;
  wire                                   cfg_rate;
  wire                                   cfg_payload;
  wire                                   cfg_rearm;
  wire                                   cfg_chain;
  wire [                  NVU_PSR_W-1:0] cfg_psr;
  wire [                 NVU_TIME_W-1:0] cfg_dx_time;
  wire [              NVU_ANT_DLY_W-1:0] cfg_tx_ant_dly;
  wire [              NVU_ANT_DLY_W-1:0] cfg_rx_ant_dly;
  wire [              NVU_TIMEOUT_W-1:0] cfg_pto;
  wire [              NVU_TIMEOUT_W-1:0] cfg_sfdto;
  wire [              NVU_TIMEOUT_W-1:0] cfg_fto;
  wire [                  NVU_NCO_W-1:0] cfg_nco_init;
  wire                                   cfg_agc_en;
  wire [                 NVU_GAIN_W-1:0] cfg_agc_init;
  wire [            NVU_AGC_LEVEL_W-1:0] cfg_agc_high;
  wire [            NVU_AGC_LEVEL_W-1:0] cfg_agc_low;
  wire [             NVU_DC_SHIFT_W-1:0] cfg_dc_shift;
  wire [                    NVU_M_W-1:0] cfg_acq_m;
  wire [             NVU_ACQ_CFAR_W-1:0] cfg_acq_cfar;
  wire [                  NVU_TAP_W-1:0] cfg_cir_peak;
  wire [            NVU_CIR_SHIFT_W-1:0] cfg_cir_shift;
  wire [             NVU_FP_FIELD_W-1:0] cfg_fp_noise;
  wire [             NVU_FP_FIELD_W-1:0] cfg_fp_peak;
  wire [           NVU_STS_OFFSET_W-1:0] cfg_sts_offset;
  wire [           NVU_STS_MARGIN_W-1:0] cfg_sts_margin;
  wire [              NVU_STS_PNR_W-1:0] cfg_sts_pnr;
  wire [                 NVU_APB_DW-1:0] cfg_sts_frame;
  wire [               NVU_TX_LEN_W-1:0] cfg_tx_len;
  wire [                 NVU_APB_DW-1:0] cfg_cfo;
  wire [                 NVU_APB_DW-1:0] cfg_sfd;
  wire [                 NVU_APB_DW-1:0] cfg_det;
  wire [                 NVU_CODE_W-1:0] host_code;
  wire [              NVU_SFD_TBL_W-1:0] host_sfd_tbl;
  wire [             NVU_HOST_KEY_W-1:0] host_sts_key;
  wire [             NVU_HOST_KEY_W-1:0] host_sts_iv;
  wire                                   host_cir_rd;
  wire                                   host_cir_chain;
  wire [                  NVU_TAP_W-1:0] host_cir_addr;
  wire [                 NVU_APB_DW-1:0] host_tx_buf_rdata;

  // Sequencer
  wire [                 NVU_TIME_W-1:0] seq_time;
  wire [                NVU_PHASE_W-1:0] seq_phase;
  wire                                   seq_abort;
  wire                                   seq_cfg_load;
  wire                                   seq_busy;
  wire                                   seq_tx_start;
  wire [                 NVU_LANE_W-1:0] seq_tx_lane;
  wire                                   seq_rx_start;
  wire                                   seq_rx_on;
  wire                                   seq_frame_end;
  wire [                  NVU_EVT_W-1:0] seq_evt;
  wire                                   seq_res_open;
  wire                                   seq_res_is_tx;
  wire                                   seq_res_failed;
  wire [                 NVU_TIME_W-1:0] seq_tx_ts;
  wire [                 NVU_TIME_W-1:0] seq_rx_ts;
  wire [                 NVU_TIME_W-1:0] seq_rmarker;
  wire [                 NVU_TIME_W-1:0] seq_sts_ts;
  wire                                   seq_ts_valid;
  wire                                   seq_sts_valid;
  wire                                   seq_attack;
  wire                                   seq_abandon;

  // Transmitter
  wire                                   tx_busy;
  wire                                   tx_done;
  wire                                   tx_buf_rd;
  wire [                 NVU_BUF_AW-1:0] tx_buf_addr;
  wire [                            1:0] tx_sts_take;

  // STS unit
  wire [                            1:0] sts_tx_bits;
  wire                                   sts_tx_valid;
  wire                                   sts_done;
  wire                                   sts_cir_sat;
  wire                                   sts_underrun;
  // nvu_fp reads the STS CIR through the read port, so the streamed copy and the busy flag are
  // left unconnected and removed by synthesis
  /* verilator lint_off UNUSEDSIGNAL */
  wire                                   sts_cir_valid;
  wire [              NVU_STS_TAP_W-1:0] sts_cir_tap;
  wire                                   sts_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [   NVU_CHAINS*NVU_STS_ACC_W-1:0] sts_cir_i;
  wire [   NVU_CHAINS*NVU_STS_ACC_W-1:0] sts_cir_q;
  wire                                   sts_part_valid;
  wire [   NVU_CHAINS*NVU_STS_ACC_W-1:0] sts_part_i;
  wire [   NVU_CHAINS*NVU_STS_ACC_W-1:0] sts_part_q;

  // Receive chains, chain c at [c*W +: W]
  wire [       NVU_CHAINS*ChainSmpW-1:0] rfe_i;
  wire [       NVU_CHAINS*ChainSmpW-1:0] rfe_q;
  wire [                 NVU_CHAINS-1:0] rfe_valid;
  wire [       NVU_CHAINS*NVU_CYC_W-1:0] rfe_cyc;
  wire [                 NVU_CHAINS-1:0] rfe_gain_step;
  wire [NVU_CHAINS*NVU_GAIN_DELTA_W-1:0] rfe_gain_delta;
  wire [     NVU_CHAINS*NVU_COUNT_W-1:0] rfe_clip_cnt;
  wire [       NVU_CHAINS*ChainSmpW-1:0] rfe_dly_i;
  wire [       NVU_CHAINS*ChainSmpW-1:0] rfe_dly_q;
  wire [                 NVU_CHAINS-1:0] rfe_dly_valid;
  wire [       NVU_CHAINS*NVU_CYC_W-1:0] rfe_dly_cyc;
  wire [                 NVU_CHAINS-1:0] rfe_dly_slip;
  wire [                 NVU_CHAINS-1:0] rfe_dly_slip_dir;
  wire [      NVU_CHAINS*NVU_LANE_W-1:0] rfe_dly_slip_lane;
  // Read by the equal-phase checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       NVU_CHAINS*NVU_NCO_W-1:0] rfe_nco_phase;
  /* verilator lint_on UNUSEDSIGNAL */

  // Acquisition
  wire                                   acq_detect;
  wire [                 NVU_TIME_W-1:0] acq_peak_time;
  wire [             NVU_ACQ_SLOT_W-1:0] acq_slot;
  wire [       NVU_LANES*NVU_CORR_W-1:0] acq_corr_i;
  wire [       NVU_LANES*NVU_CORR_W-1:0] acq_corr_q;
  wire                                   acq_corr_valid;
  wire [                  NVU_CYC_W-1:0] acq_corr_cyc;
  wire [            NVU_ACQ_NOISE_W-1:0] acq_noise;

  // Frame lock
  wire                                   sfd_acc_start;
  wire [                 NVU_SMPT_W-1:0] sfd_acc_time;
  wire                                   sfd_acc_freeze;
  wire                                   sfd_acc_resume;
  wire                                   sfd_commit;
  wire                                   sfd_confirm;
  wire                                   sfd_cancel;
  wire [                 NVU_TIME_W-1:0] sfd_rmarker;
  wire                                   sfd_rmarker_skip;
  wire [               NVU_ACCCNT_W-1:0] sfd_acc_count;
  wire                                   sfd_acc_on;
  wire                                   sfd_acc_sym;
  wire [                NVU_SFD_MAX-1:0] sfd_acc_neg;
  wire [                NVU_SFD_MAX-1:0] sfd_acc_zero;
  wire                                   sfd_acc_wt;
  wire [                2*NVU_CIR_W-1:0] sfd_tpl_data;
  wire                                   sfd_proj_valid;
  wire [             NVU_SFD_PROJ_W-1:0] sfd_proj_i;
  wire [             NVU_SFD_PROJ_W-1:0] sfd_proj_q;
  wire                                   sfd_proj_tpl;
  wire                                   sfd_check_pend;
  wire                                   sfd_check_pass;
  wire                                   sfd_restart;
  wire                                   sfd_abandon;

  // Offset tracker
  wire [                  NVU_NCO_W-1:0] cfo_nco_word;
  wire [                  NVU_NCO_W-1:0] cfo_nco_end;
  wire                                   cfo_nco_load;
  wire                                   cfo_coarse_done;
  wire                                   cfo_slip;
  wire                                   cfo_slip_dir;
  wire [                 NVU_LANE_W-1:0] cfo_slip_lane;
  wire [             NVU_CFO_RATE_W-1:0] cfo_rate;
  wire [            NVU_HOST_SLIP_W-1:0] cfo_slip_cnt;
  wire [             NVU_HOST_PPM_W-1:0] cfo_ppm;
  wire [             NVU_TS_DRIFT_W-1:0] cfo_drift_rx;
  wire [             NVU_TS_DRIFT_W-1:0] cfo_drift_sts;
  wire                                   cfo_drift_valid;
  // The drift terms carry the mean residuals to the timestamps, so no unit reads these
  /* verilator lint_off UNUSEDSIGNAL */
  wire [              NVU_CFO_REP_W-1:0] cfo_res_mean;
  wire [              NVU_CFO_REP_W-1:0] cfo_res_sts;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [             NVU_CFO_SPAN_W-1:0] cfo_res_span;
  wire [             NVU_CFO_SPAN_W-1:0] cfo_span_sts;
  wire                                   cfo_res_valid;
  wire [              NVU_CFO_REP_W-1:0] cfo_res_live;
  wire [              NVU_CFO_REP_W-1:0] cfo_res_tpl;

  // First path
  wire                                   fp_done;
  wire [               NVU_TS_IDX_W-1:0] fp_index;
  wire [             NVU_HOST_AMP_W-1:0] fp_amp;
  wire [             NVU_HOST_AMP_W-1:0] fp_peak;
  wire [             NVU_HOST_AMP_W-1:0] fp_noise;
  wire [            NVU_HOST_PDOA_W-1:0] fp_pdoa;
  wire [               NVU_TS_IDX_W-1:0] fp_sts_index;
  wire                                   fp_sts_trust;
  wire                                   fp_sts_rd;
  wire [              NVU_FP_STS_AW-1:0] fp_sts_addr;

  // Data receiver
  wire [             NVU_SFD_TAP_AW-1:0] dem_tpl_addr;
  wire                                   dem_phr_valid;
  wire                                   dem_phr_err;
  wire                                   dem_done;
  wire                                   dem_pay_err;
  wire [          NVU_HOST_RX_LEN_W-1:0] dem_rx_len;
  wire                                   dem_rx_rate;
  wire                                   dem_buf_we;
  wire [                 NVU_BUF_AW-1:0] dem_buf_addr;
  wire [                 NVU_APB_DW-1:0] dem_buf_wdata;
  wire [        NVU_HOST_RS_FIXED_W-1:0] dem_rs_fixed;
  wire                                   dem_phase_valid;
  wire [            NVU_DEM_PHASE_W-1:0] dem_phase_err;

  // CIR units
  wire [     NVU_CHAINS*2*NVU_CIR_W-1:0] cir_host_rdata;
  wire [                 NVU_CHAINS-1:0] cir_host_ready;
  wire [                 NVU_CHAINS-1:0] cir_dsp_valid;
  wire [       NVU_CHAINS*NVU_TAP_W-1:0] cir_dsp_tap;
  wire [       NVU_CHAINS*NVU_CIR_W-1:0] cir_dsp_i;
  wire [       NVU_CHAINS*NVU_CIR_W-1:0] cir_dsp_q;
  wire [                 NVU_CHAINS-1:0] cir_dsp_done;
  wire [                 NVU_CHAINS-1:0] cir_dsp_buf;
  wire [                 NVU_CHAINS-1:0] cir_idle;
  // The host reports the SFD unit's signed count, and chain 1 repeats chain 0's skips
  /* verilator lint_off UNUSEDSIGNAL */
  wire [    NVU_CHAINS*NVU_ACCCNT_W-1:0] cir_acc_count;
  wire [    NVU_CHAINS*NVU_ACCCNT_W-1:0] cir_skip_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [                 NVU_CHAINS-1:0] cir_sat;
  // Chain 1 repeats chain 0 for these
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                 NVU_CHAINS-1:0] cir_pub;
  wire [                 NVU_CHAINS-1:0] cir_pub_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [                 NVU_CHAINS-1:0] cir_slip_defer;

  // ==========================================================================
  // Host interface
  // ==========================================================================
  nvu_host u_host (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .paddr            (paddr),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .pprot            (pprot),
      .prdata           (prdata),
      .pready           (pready),
      .pslverr          (pslverr),
      .irq              (irq),
      .host_cmd_tx      (host_cmd_tx),
      .host_cmd_rx      (host_cmd_rx),
      .host_cmd_delayed (host_cmd_delayed),
      .host_cmd_abort   (host_cmd_abort),
      .host_pub_en      (host_pub_en),
      .cfg_prf          (cfg_prf),
      .cfg_code_len     (cfg_code_len),
      .cfg_sfd_len      (cfg_sfd_len),
      .cfg_sts_segs     (cfg_sts_segs),
      .cfg_rate         (cfg_rate),
      .cfg_payload      (cfg_payload),
      .cfg_rearm        (cfg_rearm),
      .cfg_chain        (cfg_chain),
      .cfg_psr          (cfg_psr),
      .cfg_dx_time      (cfg_dx_time),
      .cfg_tx_ant_dly   (cfg_tx_ant_dly),
      .cfg_rx_ant_dly   (cfg_rx_ant_dly),
      .cfg_pto          (cfg_pto),
      .cfg_sfdto        (cfg_sfdto),
      .cfg_fto          (cfg_fto),
      .cfg_nco_init     (cfg_nco_init),
      .cfg_agc_en       (cfg_agc_en),
      .cfg_agc_init     (cfg_agc_init),
      .cfg_agc_high     (cfg_agc_high),
      .cfg_agc_low      (cfg_agc_low),
      .cfg_dc_shift     (cfg_dc_shift),
      .cfg_acq_m        (cfg_acq_m),
      .cfg_acq_cfar     (cfg_acq_cfar),
      .cfg_cir_peak     (cfg_cir_peak),
      .cfg_cir_shift    (cfg_cir_shift),
      .cfg_fp_noise     (cfg_fp_noise),
      .cfg_fp_peak      (cfg_fp_peak),
      .cfg_sts_offset   (cfg_sts_offset),
      .cfg_sts_margin   (cfg_sts_margin),
      .cfg_sts_pnr      (cfg_sts_pnr),
      .cfg_sts_frame    (cfg_sts_frame),
      .cfg_tx_len       (cfg_tx_len),
      .cfg_cfo          (cfg_cfo),
      .cfg_sfd          (cfg_sfd),
      .cfg_det          (cfg_det),
      .host_code        (host_code),
      .host_sfd_tbl     (host_sfd_tbl),
      .host_sts_key     (host_sts_key),
      .host_sts_iv      (host_sts_iv),
      .seq_time         (seq_time),
      .seq_phase        (seq_phase),
      .seq_busy         (seq_busy),
      .seq_cfg_load     (seq_cfg_load),
      .seq_evt          (seq_evt),
      .seq_res_open     (seq_res_open),
      .seq_res_is_tx    (seq_res_is_tx),
      .seq_res_failed   (seq_res_failed),
      .seq_tx_ts        (seq_tx_ts),
      .seq_rx_ts        (seq_rx_ts),
      .seq_rmarker      (seq_rmarker),
      .seq_sts_ts       (seq_sts_ts),
      .seq_ts_valid     (seq_ts_valid),
      .seq_sts_valid    (seq_sts_valid),
      .seq_attack       (seq_attack),
      .seq_abandon      (seq_abandon),
      .seq_frame_end    (seq_frame_end),
      .sfd_restart      (sfd_restart),
      .rfe_clip_cnt     (rfe_clip_cnt),
      .rfe_gain         (afe_gain),
      .rfe_gain_step    (rfe_gain_step),
      .acq_noise        (acq_noise),
      .sfd_acc_count    (sfd_acc_count),
      .cir_skip_count   (cir_skip_count[0+:NVU_ACCCNT_W]),
      .cir_sat          (cir_sat),
      .cir_pub          (cir_pub[0]),
      .cir_pub_valid    (cir_pub_valid[0]),
      .sts_cir_sat      (sts_cir_sat),
      .fp_done          (fp_done),
      .fp_index         (fp_index),
      .fp_sts_index     (fp_sts_index),
      .fp_amp           (fp_amp),
      .fp_peak          (fp_peak),
      .fp_noise         (fp_noise),
      .fp_pdoa          (fp_pdoa),
      .cfo_ppm          (cfo_ppm),
      .cfo_nco_word     (cfo_nco_end),
      .cfo_slip_cnt     (cfo_slip_cnt),
      .cfo_slip_defer   (|cir_slip_defer),
      .dem_phr_valid    (dem_phr_valid),
      .dem_phr_err      (dem_phr_err),
      .dem_pay_err      (dem_pay_err),
      .dem_rs_fixed     (dem_rs_fixed),
      .sts_underrun     (sts_underrun),
      .dem_rx_len       (dem_rx_len),
      .dem_rx_rate      (dem_rx_rate),
      .host_cir_rd      (host_cir_rd),
      .host_cir_chain   (host_cir_chain),
      .host_cir_addr    (host_cir_addr),
      .cir_host_rdata   (cir_host_rdata),
      .cir_host_ready   (cir_host_ready),
      .tx_buf_rd        (tx_buf_rd),
      .tx_buf_addr      (tx_buf_addr),
      .host_tx_buf_rdata(host_tx_buf_rdata),
      .dem_buf_we       (dem_buf_we),
      .dem_buf_addr     (dem_buf_addr),
      .dem_buf_wdata    (dem_buf_wdata)
  );

  // ==========================================================================
  // Sequencer
  // ==========================================================================
  nvu_seq u_seq (
      .clk             (clk),
      .rst_n           (rst_sync_n),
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
      .cir_idle        (&cir_idle),
      .cir_dsp_done    (&cir_dsp_done),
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
  // Transmitter
  // ==========================================================================
  nvu_tx u_tx (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .seq_tx_start     (seq_tx_start),
      .seq_tx_lane      (seq_tx_lane),
      .seq_abort        (seq_abort),
      .seq_phase        (seq_phase),
      .cfg_prf          (cfg_prf),
      .cfg_code_len     (cfg_code_len),
      .cfg_sfd_len      (cfg_sfd_len),
      .cfg_psr          (cfg_psr),
      .cfg_sts_segs     (cfg_sts_segs),
      .cfg_payload      (cfg_payload),
      .cfg_rate         (cfg_rate),
      .cfg_tx_len       (cfg_tx_len),
      .host_code        (host_code),
      .host_sfd_tbl     (host_sfd_tbl),
      .sts_tx_bits      (sts_tx_bits),
      .sts_tx_valid     (sts_tx_valid),
      .host_tx_buf_rdata(host_tx_buf_rdata),
      .tx_pulse         (tx_pulse),
      .tx_busy          (tx_busy),
      .tx_done          (tx_done),
      .tx_buf_rd        (tx_buf_rd),
      .tx_buf_addr      (tx_buf_addr),
      .tx_sts_take      (tx_sts_take)
  );

  // ==========================================================================
  // STS keystream and STS CIR
  // ==========================================================================
  nvu_sts u_sts (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .seq_phase        (seq_phase),
      .seq_abort        (seq_abort),
      .seq_tx_start     (seq_tx_start),
      .seq_rx_start     (seq_rx_start),
      .cfg_prf          (cfg_prf),
      .cfg_sts_segs     (cfg_sts_segs),
      .cfg_sts_offset   (cfg_sts_offset),
      .cfg_sts_frame    (cfg_sts_frame),
      .cfg_chain        (cfg_chain),
      .host_sts_key     (host_sts_key),
      .host_sts_iv      (host_sts_iv),
      .tx_sts_take      (tx_sts_take),
      .sts_tx_bits      (sts_tx_bits),
      .sts_tx_valid     (sts_tx_valid),
      .rfe_dly_i        (rfe_dly_i),
      .rfe_dly_q        (rfe_dly_q),
      .rfe_dly_valid    (rfe_dly_valid),
      .rfe_dly_cyc      (rfe_dly_cyc),
      .rfe_dly_slip     (rfe_dly_slip),
      .rfe_dly_slip_dir (rfe_dly_slip_dir),
      .rfe_dly_slip_lane(rfe_dly_slip_lane),
      .sfd_confirm      (sfd_confirm),
      .sfd_rmarker      (sfd_rmarker),
      .sfd_rmarker_skip (sfd_rmarker_skip),
      .fp_sts_rd        (fp_sts_rd),
      .fp_sts_addr      (fp_sts_addr),
      .sts_cir_valid    (sts_cir_valid),
      .sts_cir_tap      (sts_cir_tap),
      .sts_cir_i        (sts_cir_i),
      .sts_cir_q        (sts_cir_q),
      .sts_done         (sts_done),
      .sts_sat          (sts_cir_sat),
      .sts_part_valid   (sts_part_valid),
      .sts_part_i       (sts_part_i),
      .sts_part_q       (sts_part_q),
      .sts_underrun     (sts_underrun),
      .sts_busy         (sts_busy)
  );

  // ==========================================================================
  // Receive chains
  // ==========================================================================
  genvar chain;
  generate
    for (chain = 0; chain < NVU_CHAINS; chain = chain + 1) begin : g_chain

      nvu_rfe u_rfe (
          .clk              (clk),
          .rst_n            (rst_sync_n),
          .adc_i            (adc_i[chain*ChainAdcW+:ChainAdcW]),
          .adc_q            (adc_q[chain*ChainAdcW+:ChainAdcW]),
          .seq_time         (seq_time),
          .seq_phase        (seq_phase),
          .seq_rx_start     (seq_rx_start),
          .seq_rx_on        (seq_rx_on),
          .seq_frame_end    (seq_frame_end),
          .seq_abort        (seq_abort),
          .acq_detect       (acq_detect),
          .cfo_nco_word     (cfo_nco_word),
          .cfo_nco_load     (cfo_nco_load),
          .cfo_slip         (cfo_slip),
          .cfo_slip_dir     (cfo_slip_dir),
          .cfo_slip_lane    (cfo_slip_lane),
          .cfg_agc_en       (cfg_agc_en),
          .cfg_agc_init     (cfg_agc_init),
          .cfg_agc_high     (cfg_agc_high),
          .cfg_agc_low      (cfg_agc_low),
          .cfg_dc_shift     (cfg_dc_shift),
          .rfe_i            (rfe_i[chain*ChainSmpW+:ChainSmpW]),
          .rfe_q            (rfe_q[chain*ChainSmpW+:ChainSmpW]),
          .rfe_valid        (rfe_valid[chain]),
          .rfe_cyc          (rfe_cyc[chain*NVU_CYC_W+:NVU_CYC_W]),
          .rfe_gain         (afe_gain[chain*NVU_GAIN_W+:NVU_GAIN_W]),
          .rfe_gain_step    (rfe_gain_step[chain]),
          .rfe_gain_delta   (rfe_gain_delta[chain*NVU_GAIN_DELTA_W+:NVU_GAIN_DELTA_W]),
          .rfe_clip_cnt     (rfe_clip_cnt[chain*NVU_COUNT_W+:NVU_COUNT_W]),
          .rfe_nco_phase    (rfe_nco_phase[chain*NVU_NCO_W+:NVU_NCO_W]),
          .rfe_dly_i        (rfe_dly_i[chain*ChainSmpW+:ChainSmpW]),
          .rfe_dly_q        (rfe_dly_q[chain*ChainSmpW+:ChainSmpW]),
          .rfe_dly_valid    (rfe_dly_valid[chain]),
          .rfe_dly_cyc      (rfe_dly_cyc[chain*NVU_CYC_W+:NVU_CYC_W]),
          .rfe_dly_slip     (rfe_dly_slip[chain]),
          .rfe_dly_slip_dir (rfe_dly_slip_dir[chain]),
          .rfe_dly_slip_lane(rfe_dly_slip_lane[chain*NVU_LANE_W+:NVU_LANE_W])
      );

      nvu_cir u_cir (
          .clk           (clk),
          .rst_n         (rst_sync_n),
          .seq_abort     (seq_abort),
          .seq_phase     (seq_phase),
          .rfe_i         (rfe_dly_i[chain*ChainSmpW+:ChainSmpW]),
          .rfe_q         (rfe_dly_q[chain*ChainSmpW+:ChainSmpW]),
          .rfe_valid     (rfe_dly_valid[chain]),
          .rfe_cyc       (rfe_dly_cyc[chain*NVU_CYC_W+:NVU_CYC_W]),
          .cfg_prf       (cfg_prf),
          .cfg_code_len  (cfg_code_len),
          .cfg_cir_shift (cfg_cir_shift),
          .host_code     (host_code),
          .sfd_acc_start (sfd_acc_start),
          .sfd_acc_time  (sfd_acc_time),
          .sfd_acc_freeze(sfd_acc_freeze),
          .sfd_acc_resume(sfd_acc_resume),
          .sfd_confirm   (sfd_confirm),
          .sfd_cancel    (sfd_cancel),
          .sfd_restart   (sfd_restart),
          .cfo_slip      (rfe_dly_slip[chain]),
          .cfo_slip_dir  (rfe_dly_slip_dir[chain]),
          .cfo_slip_lane (rfe_dly_slip_lane[chain*NVU_LANE_W+:NVU_LANE_W]),
          .fp_done       (fp_done),
          .host_pub_en   (host_pub_en),
          .host_cir_rd   (host_cir_rd & (host_cir_chain == chain)),
          .host_cir_addr (host_cir_addr),
          .cir_host_rdata(cir_host_rdata[chain*2*NVU_CIR_W+:2*NVU_CIR_W]),
          .cir_host_ready(cir_host_ready[chain]),
          .cir_dsp_valid (cir_dsp_valid[chain]),
          .cir_dsp_tap   (cir_dsp_tap[chain*NVU_TAP_W+:NVU_TAP_W]),
          .cir_dsp_i     (cir_dsp_i[chain*NVU_CIR_W+:NVU_CIR_W]),
          .cir_dsp_q     (cir_dsp_q[chain*NVU_CIR_W+:NVU_CIR_W]),
          .cir_dsp_done  (cir_dsp_done[chain]),
          .cir_dsp_buf   (cir_dsp_buf[chain]),
          .cir_idle      (cir_idle[chain]),
          .cir_acc_count (cir_acc_count[chain*NVU_ACCCNT_W+:NVU_ACCCNT_W]),
          .cir_skip_count(cir_skip_count[chain*NVU_ACCCNT_W+:NVU_ACCCNT_W]),
          .cir_sat       (cir_sat[chain]),
          .cir_pub_valid (cir_pub_valid[chain]),
          .cir_pub       (cir_pub[chain]),
          .cir_slip_defer(cir_slip_defer[chain])
      );

    end
  endgenerate

  // ==========================================================================
  // Frame lock
  // ==========================================================================
  nvu_sfd u_sfd (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .seq_phase       (seq_phase),
      .seq_abort       (seq_abort),
      .acq_detect      (acq_detect),
      .acq_peak_time   (acq_peak_time),
      .acq_slot        (acq_slot),
      .acq_corr_i      (acq_corr_i),
      .acq_corr_q      (acq_corr_q),
      .acq_corr_valid  (acq_corr_valid),
      .acq_corr_cyc    (acq_corr_cyc),
      .cfo_coarse_done (cfo_coarse_done),
      .cfo_slip        (cfo_slip),
      .cfo_slip_dir    (cfo_slip_dir),
      .cfo_slip_lane   (cfo_slip_lane),
      .cfo_rate        (cfo_rate),
      .cfg_prf         (cfg_prf),
      .cfg_code_len    (cfg_code_len),
      .cfg_sfd_len     (cfg_sfd_len),
      .cfg_cir_peak    (cfg_cir_peak),
      .cfg_sfd         (cfg_sfd),
      .cfg_det         (cfg_det),
      .cfg_acq_m       (cfg_acq_m),
      .host_sfd_tbl    (host_sfd_tbl),
      .dem_tpl_addr    (dem_tpl_addr),
      .sfd_tpl_data    (sfd_tpl_data),
      .sfd_acc_start   (sfd_acc_start),
      .sfd_acc_time    (sfd_acc_time),
      .sfd_acc_freeze  (sfd_acc_freeze),
      .sfd_acc_resume  (sfd_acc_resume),
      .sfd_acc_on      (sfd_acc_on),
      .sfd_commit      (sfd_commit),
      .sfd_confirm     (sfd_confirm),
      .sfd_cancel      (sfd_cancel),
      .sfd_rmarker     (sfd_rmarker),
      .sfd_rmarker_skip(sfd_rmarker_skip),
      .sfd_proj_valid  (sfd_proj_valid),
      .sfd_proj_i      (sfd_proj_i),
      .sfd_proj_q      (sfd_proj_q),
      .sfd_proj_tpl    (sfd_proj_tpl),
      .sfd_acc_count   (sfd_acc_count),
      .sfd_acc_sym     (sfd_acc_sym),
      .sfd_acc_neg     (sfd_acc_neg),
      .sfd_acc_zero    (sfd_acc_zero),
      .sfd_acc_wt      (sfd_acc_wt),
      .sfd_check_pend  (sfd_check_pend),
      .sfd_check_pass  (sfd_check_pass),
      .sfd_restart     (sfd_restart),
      .sfd_abandon     (sfd_abandon)
  );

  // ==========================================================================
  // Offset tracker
  // ==========================================================================
  nvu_cfo u_cfo (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .seq_phase       (seq_phase),
      .seq_abort       (seq_abort),
      .seq_rx_start    (seq_rx_start),
      .seq_frame_end   (seq_frame_end),
      .cfg_prf         (cfg_prf),
      .cfg_code_len    (cfg_code_len),
      .cfg_psr         (cfg_psr),
      .cfg_sts_segs    (cfg_sts_segs),
      .cfg_nco_init    (cfg_nco_init),
      .cfg_cfo         (cfg_cfo),
      .acq_detect      (acq_detect),
      .rfe_dly_cyc     (rfe_dly_cyc[0+:NVU_CYC_W]),
      .sfd_proj_valid  (sfd_proj_valid),
      .sfd_proj_i      (sfd_proj_i),
      .sfd_proj_q      (sfd_proj_q),
      .sfd_proj_tpl    (sfd_proj_tpl),
      .sfd_acc_start   (sfd_acc_start),
      .sfd_acc_time    (sfd_acc_time),
      .sfd_acc_on      (sfd_acc_on),
      .sfd_acc_sym     (sfd_acc_sym),
      .sfd_acc_neg     (sfd_acc_neg),
      .sfd_acc_zero    (sfd_acc_zero),
      .sfd_acc_wt      (sfd_acc_wt),
      .sfd_restart     (sfd_restart),
      .sfd_commit      (sfd_commit),
      .sfd_confirm     (sfd_confirm),
      .sfd_cancel      (sfd_cancel),
      .sfd_rmarker     (sfd_rmarker),
      .sfd_rmarker_skip(sfd_rmarker_skip),
      .sts_part_valid  (sts_part_valid),
      .sts_part_i      (sts_part_i),
      .sts_part_q      (sts_part_q),
      .dem_phase_valid (dem_phase_valid),
      .dem_phase_err   (dem_phase_err),
      .cfo_nco_word    (cfo_nco_word),
      .cfo_nco_load    (cfo_nco_load),
      .cfo_coarse_done (cfo_coarse_done),
      .cfo_slip        (cfo_slip),
      .cfo_slip_dir    (cfo_slip_dir),
      .cfo_slip_lane   (cfo_slip_lane),
      .cfo_slip_cnt    (cfo_slip_cnt),
      .cfo_rate        (cfo_rate),
      .cfo_ppm         (cfo_ppm),
      .cfo_nco_end     (cfo_nco_end),
      .cfo_res_mean    (cfo_res_mean),
      .cfo_res_span    (cfo_res_span),
      .cfo_res_sts     (cfo_res_sts),
      .cfo_span_sts    (cfo_span_sts),
      .cfo_res_tpl     (cfo_res_tpl),
      .cfo_res_valid   (cfo_res_valid),
      .cfo_res_live    (cfo_res_live),
      .cfo_drift_rx    (cfo_drift_rx),
      .cfo_drift_sts   (cfo_drift_sts),
      .cfo_drift_valid (cfo_drift_valid)
  );

  // ==========================================================================
  // First path
  // ==========================================================================
  nvu_fp u_fp (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .seq_abort     (seq_abort),
      .seq_phase     (seq_phase),
      .cir_dsp_valid (cir_dsp_valid),
      .cir_dsp_tap   (cir_dsp_tap),
      .cir_dsp_i     (cir_dsp_i),
      .cir_dsp_q     (cir_dsp_q),
      .cir_dsp_done  (cir_dsp_done),
      .cir_dsp_buf   (cir_dsp_buf),
      .sts_done      (sts_done),
      .sts_cir_i     (sts_cir_i),
      .sts_cir_q     (sts_cir_q),
      .cfo_res_span  (cfo_res_span),
      .cfo_span_sts  (cfo_span_sts),
      .cfg_cfo_scale (cfg_cfo[NVU_CFO_SCALE_W-1:0]),
      .cfg_chain     (cfg_chain),
      .cfg_cir_peak  (cfg_cir_peak),
      .cfg_fp_noise  (cfg_fp_noise),
      .cfg_fp_peak   (cfg_fp_peak),
      .cfg_sts_segs  (cfg_sts_segs),
      .cfg_sts_offset(cfg_sts_offset),
      .cfg_sts_pnr   (cfg_sts_pnr),
      .fp_sts_rd     (fp_sts_rd),
      .fp_sts_addr   (fp_sts_addr),
      .fp_done       (fp_done),
      .fp_index      (fp_index),
      .fp_amp        (fp_amp),
      .fp_peak       (fp_peak),
      .fp_noise      (fp_noise),
      .fp_pdoa       (fp_pdoa),
      .fp_sts_index  (fp_sts_index),
      .fp_sts_trust  (fp_sts_trust)
  );

  // ==========================================================================
  // Acquisition
  // ==========================================================================
  nvu_acq u_acq (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .rfe_i_0         (rfe_i[0+:ChainSmpW]),
      .rfe_q_0         (rfe_q[0+:ChainSmpW]),
      .rfe_valid_0     (rfe_valid[0]),
      .rfe_cyc_0       (rfe_cyc[0+:NVU_CYC_W]),
      .rfe_gain_step_0 (rfe_gain_step[0]),
      .rfe_gain_delta_0(rfe_gain_delta[0+:NVU_GAIN_DELTA_W]),
      .rfe_i_1         (rfe_i[ChainSmpW+:ChainSmpW]),
      .rfe_q_1         (rfe_q[ChainSmpW+:ChainSmpW]),
      .rfe_valid_1     (rfe_valid[1]),
      .rfe_cyc_1       (rfe_cyc[NVU_CYC_W+:NVU_CYC_W]),
      .rfe_gain_step_1 (rfe_gain_step[1]),
      .rfe_gain_delta_1(rfe_gain_delta[NVU_GAIN_DELTA_W+:NVU_GAIN_DELTA_W]),
      .cfg_chain       (cfg_chain),
      .cfg_prf         (cfg_prf),
      .cfg_code_len    (cfg_code_len),
      .cfg_acq_m       (cfg_acq_m),
      .cfg_acq_cfar    (cfg_acq_cfar),
      .host_code       (host_code),
      .seq_phase       (seq_phase),
      .seq_rx_start    (seq_rx_start),
      .seq_abort       (seq_abort),
      .acq_detect      (acq_detect),
      .acq_peak_time   (acq_peak_time),
      .acq_slot        (acq_slot),
      .acq_corr_i      (acq_corr_i),
      .acq_corr_q      (acq_corr_q),
      .acq_corr_valid  (acq_corr_valid),
      .acq_corr_cyc    (acq_corr_cyc),
      .acq_noise       (acq_noise)
  );

  // ==========================================================================
  // Data receiver
  // ==========================================================================
  nvu_dem u_dem (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .seq_phase        (seq_phase),
      .seq_abort        (seq_abort),
      .seq_rx_start     (seq_rx_start),
      .cfg_prf          (cfg_prf),
      .cfg_chain        (cfg_chain),
      .cfg_payload      (cfg_payload),
      .cfg_sts_segs     (cfg_sts_segs),
      .host_code        (host_code),
      .rfe_dly_i        (rfe_dly_i),
      .rfe_dly_q        (rfe_dly_q),
      .rfe_dly_valid    (rfe_dly_valid),
      .rfe_dly_cyc      (rfe_dly_cyc),
      .rfe_dly_slip     (rfe_dly_slip),
      .rfe_dly_slip_dir (rfe_dly_slip_dir),
      .rfe_dly_slip_lane(rfe_dly_slip_lane),
      .sfd_commit       (sfd_commit),
      .sfd_confirm      (sfd_confirm),
      .sfd_cancel       (sfd_cancel),
      .sfd_rmarker      (sfd_rmarker),
      .sfd_rmarker_skip (sfd_rmarker_skip),
      .cfo_res_live     (cfo_res_live),
      .cfo_res_tpl      (cfo_res_tpl),
      .cfo_res_valid    (cfo_res_valid),
      .dem_tpl_addr     (dem_tpl_addr),
      .sfd_tpl_data     (sfd_tpl_data),
      .dem_phr_valid    (dem_phr_valid),
      .dem_phr_err      (dem_phr_err),
      .dem_done         (dem_done),
      .dem_pay_err      (dem_pay_err),
      .dem_rx_len       (dem_rx_len),
      .dem_rx_rate      (dem_rx_rate),
      .dem_rs_fixed     (dem_rs_fixed),
      .dem_buf_we       (dem_buf_we),
      .dem_buf_addr     (dem_buf_addr),
      .dem_buf_wdata    (dem_buf_wdata),
      .dem_phase_valid  (dem_phase_valid),
      .dem_phase_err    (dem_phase_err)
  );

endmodule
