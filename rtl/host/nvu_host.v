// ============================================================================
// nvu_host.v : APB4 register file, buffers and interrupts
// ============================================================================
module nvu_host (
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
    host_cmd_tx,
    host_cmd_rx,
    host_cmd_delayed,
    host_cmd_abort,
    host_pub_en,
    cfg_prf,
    cfg_code_len,
    cfg_sfd_len,
    cfg_sts_segs,
    cfg_rate,
    cfg_payload,
    cfg_rearm,
    cfg_chain,
    cfg_psr,
    cfg_dx_time,
    cfg_tx_ant_dly,
    cfg_rx_ant_dly,
    cfg_pto,
    cfg_sfdto,
    cfg_fto,
    cfg_nco_init,
    cfg_agc_en,
    cfg_agc_init,
    cfg_agc_high,
    cfg_agc_low,
    cfg_dc_shift,
    cfg_acq_m,
    cfg_acq_cfar,
    cfg_cir_peak,
    cfg_cir_shift,
    cfg_fp_noise,
    cfg_fp_peak,
    cfg_sts_offset,
    cfg_sts_margin,
    cfg_sts_pnr,
    cfg_sts_frame,
    cfg_tx_len,
    cfg_cfo,
    cfg_sfd,
    cfg_det,
    host_code,
    host_sfd_tbl,
    host_sts_key,
    host_sts_iv,
    seq_time,
    seq_phase,
    seq_busy,
    seq_cfg_load,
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
    seq_abandon,
    seq_frame_end,
    sfd_restart,
    rfe_clip_cnt,
    rfe_gain,
    rfe_gain_step,
    acq_noise,
    sfd_acc_count,
    cir_skip_count,
    cir_sat,
    cir_pub,
    cir_pub_valid,
    sts_cir_sat,
    fp_done,
    fp_index,
    fp_sts_index,
    fp_amp,
    fp_peak,
    fp_noise,
    fp_pdoa,
    cfo_ppm,
    cfo_nco_word,
    cfo_slip_cnt,
    cfo_slip_defer,
    dem_phr_valid,
    dem_phr_err,
    dem_pay_err,
    dem_rs_fixed,
    sts_underrun,
    dem_rx_len,
    dem_rx_rate,
    host_cir_rd,
    host_cir_chain,
    host_cir_addr,
    cir_host_rdata,
    cir_host_ready,
    tx_buf_rd,
    tx_buf_addr,
    host_tx_buf_rdata,
    dem_buf_we,
    dem_buf_addr,
    dem_buf_wdata
);

  // Shared constants, most of them used by other units
  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_regs.vh"
  `include "nvu_host_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;

  // APB4 slave
  input wire [NVU_APB_AW-1:0] paddr;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [NVU_APB_DW-1:0] pwdata;
  input wire [3:0] pstrb;
  /* verilator lint_off UNUSEDSIGNAL */
  // APB4 protection is ignored by this slave
  input wire [2:0] pprot;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [NVU_APB_DW-1:0] prdata;
  output wire pready;
  output wire pslverr;
  output wire irq;

  // Commands and set ownership
  output wire host_cmd_tx;
  output wire host_cmd_rx;
  output wire host_cmd_delayed;
  output wire host_cmd_abort;
  output wire host_pub_en;

  // Active set and tables
  output wire cfg_prf;
  output wire cfg_code_len;
  output wire cfg_sfd_len;
  output wire [NVU_STSSEG_W-1:0] cfg_sts_segs;
  output wire cfg_rate;
  output wire cfg_payload;
  output wire cfg_rearm;
  output wire cfg_chain;
  output wire [NVU_PSR_W-1:0] cfg_psr;
  output wire [NVU_TIME_W-1:0] cfg_dx_time;
  output wire [NVU_ANT_DLY_W-1:0] cfg_tx_ant_dly;
  output wire [NVU_ANT_DLY_W-1:0] cfg_rx_ant_dly;
  output wire [NVU_TIMEOUT_W-1:0] cfg_pto;
  output wire [NVU_TIMEOUT_W-1:0] cfg_sfdto;
  output wire [NVU_TIMEOUT_W-1:0] cfg_fto;
  output wire [NVU_NCO_W-1:0] cfg_nco_init;
  output wire cfg_agc_en;
  output wire [NVU_GAIN_W-1:0] cfg_agc_init;
  output wire [NVU_AGC_LEVEL_W-1:0] cfg_agc_high;
  output wire [NVU_AGC_LEVEL_W-1:0] cfg_agc_low;
  output wire [NVU_DC_SHIFT_W-1:0] cfg_dc_shift;
  output wire [NVU_M_W-1:0] cfg_acq_m;
  output wire [NVU_ACQ_CFAR_W-1:0] cfg_acq_cfar;
  output wire [NVU_TAP_W-1:0] cfg_cir_peak;
  output wire [NVU_CIR_SHIFT_W-1:0] cfg_cir_shift;
  output wire [NVU_FP_FIELD_W-1:0] cfg_fp_noise;
  output wire [NVU_FP_FIELD_W-1:0] cfg_fp_peak;
  output wire [NVU_STS_OFFSET_W-1:0] cfg_sts_offset;
  output wire [NVU_STS_MARGIN_W-1:0] cfg_sts_margin;
  output wire [NVU_STS_PNR_W-1:0] cfg_sts_pnr;
  output wire [NVU_APB_DW-1:0] cfg_sts_frame;
  output wire [NVU_TX_LEN_W-1:0] cfg_tx_len;
  output wire [NVU_APB_DW-1:0] cfg_cfo;
  output wire [NVU_APB_DW-1:0] cfg_sfd;
  output wire [NVU_APB_DW-1:0] cfg_det;
  output wire [NVU_CODE_W-1:0] host_code;
  output wire [NVU_SFD_TBL_W-1:0] host_sfd_tbl;
  output wire [NVU_HOST_KEY_W-1:0] host_sts_key;
  output wire [NVU_HOST_KEY_W-1:0] host_sts_iv;

  // Sequencer
  input wire [NVU_TIME_W-1:0] seq_time;
  input wire [NVU_PHASE_W-1:0] seq_phase;
  input wire seq_busy;
  input wire seq_cfg_load;
  input wire [NVU_EVT_W-1:0] seq_evt;
  input wire seq_res_open;
  input wire seq_res_is_tx;
  input wire seq_res_failed;
  input wire [NVU_TIME_W-1:0] seq_tx_ts;
  input wire [NVU_TIME_W-1:0] seq_rx_ts;
  input wire [NVU_TIME_W-1:0] seq_rmarker;
  input wire [NVU_TIME_W-1:0] seq_sts_ts;
  input wire seq_ts_valid;
  input wire seq_sts_valid;
  input wire seq_attack;
  input wire seq_abandon;
  input wire seq_frame_end;
  input wire sfd_restart;

  // Per-frame statistics
  input wire [NVU_CHAINS*NVU_COUNT_W-1:0] rfe_clip_cnt;
  input wire [NVU_CHAINS*NVU_GAIN_W-1:0] rfe_gain;
  input wire [NVU_CHAINS-1:0] rfe_gain_step;
  input wire [NVU_HOST_AMP_W-1:0] acq_noise;
  input wire [NVU_ACCCNT_W-1:0] sfd_acc_count;
  input wire [NVU_ACCCNT_W-1:0] cir_skip_count;
  input wire [NVU_CHAINS-1:0] cir_sat;
  input wire cir_pub;
  input wire cir_pub_valid;
  input wire sts_cir_sat;
  input wire fp_done;
  input wire [NVU_TS_IDX_W-1:0] fp_index;
  input wire [NVU_TS_IDX_W-1:0] fp_sts_index;
  input wire [NVU_HOST_AMP_W-1:0] fp_amp;
  input wire [NVU_HOST_AMP_W-1:0] fp_peak;
  input wire [NVU_HOST_AMP_W-1:0] fp_noise;
  input wire [NVU_HOST_PDOA_W-1:0] fp_pdoa;
  input wire [NVU_HOST_PPM_W-1:0] cfo_ppm;
  input wire [NVU_NCO_W-1:0] cfo_nco_word;
  input wire [NVU_HOST_SLIP_W-1:0] cfo_slip_cnt;
  input wire cfo_slip_defer;
  input wire dem_phr_valid;
  input wire dem_phr_err;
  input wire dem_pay_err;
  input wire [NVU_HOST_RS_FIXED_W-1:0] dem_rs_fixed;
  input wire sts_underrun;
  input wire [NVU_HOST_RX_LEN_W-1:0] dem_rx_len;
  input wire dem_rx_rate;

  // CIR window read port
  output wire host_cir_rd;
  output wire host_cir_chain;
  output wire [NVU_TAP_W-1:0] host_cir_addr;
  input wire [NVU_CHAINS*2*NVU_CIR_W-1:0] cir_host_rdata;
  input wire [NVU_CHAINS-1:0] cir_host_ready;

  // TX buffer read port
  input wire tx_buf_rd;
  input wire [NVU_BUF_AW-1:0] tx_buf_addr;
  output wire [NVU_APB_DW-1:0] host_tx_buf_rdata;

  // RX buffer write port
  input wire dem_buf_we;
  input wire [NVU_BUF_AW-1:0] dem_buf_addr;
  input wire [NVU_APB_DW-1:0] dem_buf_wdata;

  // ==========================================================================
  // Busy lock
  // ==========================================================================
  // A start pulse in flight counts as busy, because the sequencer leaves idle only in the cycle
  // after it.
  wire busy = seq_busy | host_cmd_tx | host_cmd_rx;

  // ==========================================================================
  // APB front end
  // ==========================================================================
  wire [NVU_APB_DW-1:0] reg_rdata;
  wire reg_rd;
  wire reg_wr;
  wire [NVU_APB_AW-1:0] reg_wr_addr;
  wire acc_blocked;
  wire cmd_illegal;
  wire win_req;
  wire win_err;
  wire win_ready;
  wire [NVU_APB_DW-1:0] win_rdata;

  nvu_host_apb u_apb (
      .clk        (clk),
      .rst_n      (rst_n),
      .paddr      (paddr),
      .psel       (psel),
      .penable    (penable),
      .pwrite     (pwrite),
      .pwdata     (pwdata),
      .pstrb      (pstrb),
      .prdata     (prdata),
      .pready     (pready),
      .pslverr    (pslverr),
      .busy       (busy),
      .reg_rdata  (reg_rdata),
      .reg_rd     (reg_rd),
      .reg_wr     (reg_wr),
      .reg_wr_addr(reg_wr_addr),
      .acc_blocked(acc_blocked),
      .cmd_illegal(cmd_illegal),
      .win_req    (win_req),
      .win_err    (win_err),
      .win_ready  (win_ready),
      .win_rdata  (win_rdata)
  );

  wire [NVU_APB_AW-1:0] rd_addr = {paddr[NVU_APB_AW-1:2], 2'b00};

  // ==========================================================================
  // Configuration, commands and tables
  // ==========================================================================
  wire [NVU_APB_DW-1:0] cfg_rdata;
  wire dirty;
  wire cmd_refused;
  wire key_refused;
  wire table_refused;

  nvu_host_cfg u_cfg (
      .clk             (clk),
      .rst_n           (rst_n),
      .reg_wr          (reg_wr),
      .reg_wr_addr     (reg_wr_addr),
      .reg_wdata       (pwdata),
      .acc_blocked     (acc_blocked),
      .rd_addr         (rd_addr),
      .rd_data         (cfg_rdata),
      .seq_cfg_load    (seq_cfg_load),
      .host_cmd_tx     (host_cmd_tx),
      .host_cmd_rx     (host_cmd_rx),
      .host_cmd_delayed(host_cmd_delayed),
      .host_cmd_abort  (host_cmd_abort),
      .dirty           (dirty),
      .cmd_refused     (cmd_refused),
      .key_refused     (key_refused),
      .table_refused   (table_refused),
      .cfg_prf         (cfg_prf),
      .cfg_code_len    (cfg_code_len),
      .cfg_sfd_len     (cfg_sfd_len),
      .cfg_sts_segs    (cfg_sts_segs),
      .cfg_rate        (cfg_rate),
      .cfg_payload     (cfg_payload),
      .cfg_rearm       (cfg_rearm),
      .cfg_chain       (cfg_chain),
      .cfg_psr         (cfg_psr),
      .cfg_dx_time     (cfg_dx_time),
      .cfg_tx_ant_dly  (cfg_tx_ant_dly),
      .cfg_rx_ant_dly  (cfg_rx_ant_dly),
      .cfg_pto         (cfg_pto),
      .cfg_sfdto       (cfg_sfdto),
      .cfg_fto         (cfg_fto),
      .cfg_nco_init    (cfg_nco_init),
      .cfg_agc_en      (cfg_agc_en),
      .cfg_agc_init    (cfg_agc_init),
      .cfg_agc_high    (cfg_agc_high),
      .cfg_agc_low     (cfg_agc_low),
      .cfg_dc_shift    (cfg_dc_shift),
      .cfg_acq_m       (cfg_acq_m),
      .cfg_acq_cfar    (cfg_acq_cfar),
      .cfg_cir_peak    (cfg_cir_peak),
      .cfg_cir_shift   (cfg_cir_shift),
      .cfg_fp_noise    (cfg_fp_noise),
      .cfg_fp_peak     (cfg_fp_peak),
      .cfg_sts_offset  (cfg_sts_offset),
      .cfg_sts_margin  (cfg_sts_margin),
      .cfg_sts_pnr     (cfg_sts_pnr),
      .cfg_sts_frame   (cfg_sts_frame),
      .cfg_tx_len      (cfg_tx_len),
      .cfg_cfo         (cfg_cfo),
      .cfg_sfd         (cfg_sfd),
      .cfg_det         (cfg_det),
      .host_code       (host_code),
      .host_sfd_tbl    (host_sfd_tbl),
      .host_sts_key    (host_sts_key),
      .host_sts_iv     (host_sts_iv)
  );

  // ==========================================================================
  // Buffers and CIR window
  // ==========================================================================
  wire txbuf_refused;

  nvu_host_buf u_buf (
      .clk              (clk),
      .rst_n            (rst_n),
      .busy             (busy),
      .win_req          (win_req),
      .win_err          (win_err),
      .win_write        (pwrite),
      .win_addr         (paddr),
      .win_wdata        (pwdata),
      .win_ready        (win_ready),
      .win_rdata        (win_rdata),
      .txbuf_refused    (txbuf_refused),
      .tx_buf_rd        (tx_buf_rd),
      .tx_buf_addr      (tx_buf_addr),
      .host_tx_buf_rdata(host_tx_buf_rdata),
      .dem_buf_we       (dem_buf_we),
      .dem_buf_addr     (dem_buf_addr),
      .dem_buf_wdata    (dem_buf_wdata),
      .cir_pub_valid    (cir_pub_valid),
      .host_cir_rd      (host_cir_rd),
      .host_cir_chain   (host_cir_chain),
      .host_cir_addr    (host_cir_addr),
      .cir_host_rdata   (cir_host_rdata),
      .cir_host_ready   (cir_host_ready)
  );

  // ==========================================================================
  // Results, events and interrupt
  // ==========================================================================
  wire [NVU_APB_DW-1:0] res_rdata;
  reg  [ NVU_ERR_W-1:0] err_set;

  always @(*) begin
    err_set                       = {NVU_ERR_W{1'b0}};
    err_set[NVU_ERR_BUSY_KEY]     = key_refused;
    err_set[NVU_ERR_BUSY_TABLE]   = table_refused;
    err_set[NVU_ERR_BUSY_TXBUF]   = txbuf_refused;
    err_set[NVU_ERR_CMD_BUSY]     = cmd_refused;
    err_set[NVU_ERR_SLIP_DEFER]   = cfo_slip_defer;
    err_set[NVU_ERR_CMD_ILLEGAL]  = cmd_illegal;
    err_set[NVU_ERR_STS_UNDERRUN] = sts_underrun;
  end

  wire busy_wr = key_refused | table_refused | txbuf_refused;

  wire hold;

  nvu_host_res u_res (
      .clk           (clk),
      .rst_n         (rst_n),
      .reg_wr        (reg_wr),
      .reg_wr_addr   (reg_wr_addr),
      .reg_wdata     (pwdata[NVU_EVT_W-1:0]),
      .rd_addr       (rd_addr),
      .rd_data       (res_rdata),
      .busy_wr       (busy_wr),
      .err_set       (err_set),
      .seq_evt       (seq_evt),
      .seq_res_open  (seq_res_open),
      .seq_res_is_tx (seq_res_is_tx),
      .seq_res_failed(seq_res_failed),
      .seq_tx_ts     (seq_tx_ts),
      .seq_rx_ts     (seq_rx_ts),
      .seq_rmarker   (seq_rmarker),
      .seq_sts_ts    (seq_sts_ts),
      .seq_ts_valid  (seq_ts_valid),
      .seq_sts_valid (seq_sts_valid),
      .seq_attack    (seq_attack),
      .seq_abandon   (seq_abandon),
      .seq_frame_end (seq_frame_end),
      .sfd_restart   (sfd_restart),
      .rfe_clip_cnt  (rfe_clip_cnt),
      .rfe_gain      (rfe_gain),
      .rfe_gain_step (rfe_gain_step),
      .acq_noise     (acq_noise),
      .sfd_acc_count (sfd_acc_count),
      .cir_skip_count(cir_skip_count),
      .cir_sat       (cir_sat),
      .cir_pub       (cir_pub),
      .sts_cir_sat   (sts_cir_sat),
      .fp_done       (fp_done),
      .fp_index      (fp_index),
      .fp_sts_index  (fp_sts_index),
      .fp_amp        (fp_amp),
      .fp_peak       (fp_peak),
      .fp_noise      (fp_noise),
      .fp_pdoa       (fp_pdoa),
      .cfo_ppm       (cfo_ppm),
      .cfo_nco_word  (cfo_nco_word),
      .cfo_slip_cnt  (cfo_slip_cnt),
      .dem_phr_valid (dem_phr_valid),
      .dem_phr_err   (dem_phr_err),
      .dem_pay_err   (dem_pay_err),
      .dem_rs_fixed  (dem_rs_fixed),
      .dem_rx_len    (dem_rx_len),
      .dem_rx_rate   (dem_rx_rate),
      .host_hold     (hold),
      .host_pub_en   (host_pub_en),
      .irq           (irq)
  );

  // ==========================================================================
  // Identification, status and system time
  // ==========================================================================
  reg [NVU_HOST_TS_HI_W-1:0] time_hi_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_hi_q <= {NVU_HOST_TS_HI_W{1'b0}};
    end else if (reg_rd && rd_addr == NVU_REG_SYS_TIME_LO) begin
      time_hi_q <= seq_time[NVU_TIME_W-1:NVU_APB_DW];
    end
  end

  reg [NVU_APB_DW-1:0] top_rdata;

  always @(*) begin
    top_rdata = {NVU_APB_DW{1'b0}};
    case (rd_addr)
      NVU_REG_ID:          top_rdata = NVU_ID_VALUE;
      NVU_REG_VERSION:     top_rdata = NVU_VERSION_VALUE;
      NVU_REG_STATUS: begin
        top_rdata[NVU_STATUS_PHASE_LSB+:NVU_PHASE_W] = seq_phase;
        top_rdata[NVU_STATUS_BUSY]                   = busy;
        top_rdata[NVU_STATUS_CIR_VALID]              = cir_pub_valid;
        top_rdata[NVU_STATUS_DIRTY]                  = dirty;
        top_rdata[NVU_STATUS_HELD]                   = hold;
      end
      NVU_REG_SYS_TIME_LO: top_rdata = seq_time[NVU_APB_DW-1:0];
      NVU_REG_SYS_TIME_HI: top_rdata[NVU_HOST_TS_HI_W-1:0] = time_hi_q;
      default:             top_rdata = {NVU_APB_DW{1'b0}};
    endcase
  end

  assign reg_rdata = top_rdata | cfg_rdata | res_rdata;

endmodule
