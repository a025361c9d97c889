// ============================================================================
// nvu_xstart_tb.sv : unit netlist leaving reset from X
// ============================================================================

`timescale 1ns / 1ps

module nvu_xstart_tb;

  `include "nvu_params.vh"
  `include "nvu_rfe_defs.vh"
  `include "nvu_acq_defs.vh"
  `include "nvu_sfd_defs.vh"
  `include "nvu_dem_defs.vh"
  `include "nvu_sts_defs.vh"
  `include "nvu_cfo_defs.vh"
  `include "nvu_fp_defs.vh"

  localparam realtime CLK_HALF = 8.0;
  localparam integer ResetCycles = 8;
  localparam integer CheckCycles = 256;
  localparam integer PortW = 1024;

  reg clk = 1'b0;
  reg rst_n = 1'bx;

  always #(CLK_HALF) clk = ~clk;

  // ==========================================================================
  // Unit under test
  // ==========================================================================
  // Every input is tied to 0, which is the idle value of every command,
  // strobe and phase input and a defined value for the rest.
`ifdef NVU_XSTART_HOST
  localparam string Unit = "nvu_host";

  wire [          31:0] prdata;
  wire                  pready;
  wire                  pslverr;
  wire                  irq;
  wire                  host_cmd_tx;
  wire                  host_cmd_rx;
  wire                  host_cmd_delayed;
  wire                  host_cmd_abort;
  wire                  host_pub_en;
  wire                  cfg_prf;
  wire                  cfg_code_len;
  wire                  cfg_sfd_len;
  wire [           1:0] cfg_sts_segs;
  wire                  cfg_rate;
  wire                  cfg_payload;
  wire                  cfg_rearm;
  wire                  cfg_chain;
  wire [          12:0] cfg_psr;
  wire [          39:0] cfg_dx_time;
  wire [          15:0] cfg_tx_ant_dly;
  wire [          15:0] cfg_rx_ant_dly;
  wire [          31:0] cfg_pto;
  wire [          31:0] cfg_sfdto;
  wire [          31:0] cfg_fto;
  wire [          23:0] cfg_nco_init;
  wire                  cfg_agc_en;
  wire [           4:0] cfg_agc_init;
  wire [           6:0] cfg_agc_high;
  wire [           6:0] cfg_agc_low;
  wire [           3:0] cfg_dc_shift;
  wire [           4:0] cfg_acq_m;
  wire [           7:0] cfg_acq_cfar;
  wire [           8:0] cfg_cir_peak;
  wire [           3:0] cfg_cir_shift;
  wire [           7:0] cfg_fp_noise;
  wire [           7:0] cfg_fp_peak;
  wire [           7:0] cfg_sts_offset;
  wire [           7:0] cfg_sts_margin;
  wire [           7:0] cfg_sts_pnr;
  wire [          31:0] cfg_sts_frame;
  wire [           9:0] cfg_tx_len;
  wire [          31:0] cfg_cfo;
  wire [          31:0] cfg_sfd;
  wire [          31:0] cfg_det;
  wire [NVU_CODE_W-1:0] host_code;
  wire [          31:0] host_sfd_tbl;
  wire [         127:0] host_sts_key;
  wire [         127:0] host_sts_iv;
  wire                  host_cir_rd;
  wire                  host_cir_chain;
  wire [ NVU_TAP_W-1:0] host_cir_addr;
  wire [          31:0] host_tx_buf_rdata;

  nvu_host dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .paddr            ('0),
      .psel             ('0),
      .penable          ('0),
      .pwrite           ('0),
      .pwdata           ('0),
      .pstrb            ('0),
      .pprot            ('0),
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
      .seq_time         ('0),
      .seq_phase        ('0),
      .seq_busy         ('0),
      .seq_cfg_load     ('0),
      .seq_evt          ('0),
      .seq_res_open     ('0),
      .seq_res_is_tx    ('0),
      .seq_res_failed   ('0),
      .seq_tx_ts        ('0),
      .seq_rx_ts        ('0),
      .seq_rmarker      ('0),
      .seq_sts_ts       ('0),
      .seq_ts_valid     ('0),
      .seq_sts_valid    ('0),
      .seq_attack       ('0),
      .seq_abandon      ('0),
      .sfd_restart      ('0),
      .seq_frame_end    ('0),
      .rfe_clip_cnt     ('0),
      .rfe_gain         ('0),
      .rfe_gain_step    ('0),
      .acq_noise        ('0),
      .sfd_acc_count    ('0),
      .cir_skip_count   ('0),
      .cir_sat          ('0),
      .cir_pub          ('0),
      .cir_pub_valid    ('0),
      .sts_cir_sat      ('0),
      .fp_done          ('0),
      .fp_index         ('0),
      .fp_sts_index     ('0),
      .fp_amp           ('0),
      .fp_peak          ('0),
      .fp_noise         ('0),
      .fp_pdoa          ('0),
      .cfo_ppm          ('0),
      .cfo_nco_word     ('0),
      .cfo_slip_cnt     ('0),
      .cfo_slip_defer   ('0),
      .dem_phr_valid    ('0),
      .dem_phr_err      ('0),
      .dem_pay_err      ('0),
      .dem_rs_fixed     ('0),
      .sts_underrun     ('0),
      .dem_rx_len       ('0),
      .dem_rx_rate      ('0),
      .host_cir_rd      (host_cir_rd),
      .host_cir_chain   (host_cir_chain),
      .host_cir_addr    (host_cir_addr),
      .cir_host_rdata   ('0),
      .cir_host_ready   ('0),
      .tx_buf_rd        ('0),
      .tx_buf_addr      ('0),
      .host_tx_buf_rdata(host_tx_buf_rdata),
      .dem_buf_we       ('0),
      .dem_buf_addr     ('0),
      .dem_buf_wdata    ('0)
  );

  task automatic sample_ports();
    control("pready", pready);
    control("pslverr", pslverr);
    control("irq", irq);
    control("host_cmd_tx", host_cmd_tx);
    control("host_cmd_rx", host_cmd_rx);
    control("host_cmd_delayed", host_cmd_delayed);
    control("host_cmd_abort", host_cmd_abort);
    control("host_pub_en", host_pub_en);
    control("cfg_prf", cfg_prf);
    control("cfg_code_len", cfg_code_len);
    control("cfg_sfd_len", cfg_sfd_len);
    control("cfg_sts_segs", cfg_sts_segs);
    control("cfg_rate", cfg_rate);
    control("cfg_payload", cfg_payload);
    control("cfg_rearm", cfg_rearm);
    control("cfg_chain", cfg_chain);
    control("cfg_psr", cfg_psr);
    control("cfg_dx_time", cfg_dx_time);
    control("cfg_tx_ant_dly", cfg_tx_ant_dly);
    control("cfg_rx_ant_dly", cfg_rx_ant_dly);
    control("cfg_pto", cfg_pto);
    control("cfg_sfdto", cfg_sfdto);
    control("cfg_fto", cfg_fto);
    control("cfg_nco_init", cfg_nco_init);
    control("cfg_agc_en", cfg_agc_en);
    control("cfg_agc_init", cfg_agc_init);
    control("cfg_agc_high", cfg_agc_high);
    control("cfg_agc_low", cfg_agc_low);
    control("cfg_dc_shift", cfg_dc_shift);
    control("cfg_acq_m", cfg_acq_m);
    control("cfg_acq_cfar", cfg_acq_cfar);
    control("cfg_cir_peak", cfg_cir_peak);
    control("cfg_cir_shift", cfg_cir_shift);
    control("cfg_fp_noise", cfg_fp_noise);
    control("cfg_fp_peak", cfg_fp_peak);
    control("cfg_sts_offset", cfg_sts_offset);
    control("cfg_sts_margin", cfg_sts_margin);
    control("cfg_sts_pnr", cfg_sts_pnr);
    control("cfg_sts_frame", cfg_sts_frame);
    control("cfg_tx_len", cfg_tx_len);
    control("cfg_cfo", cfg_cfo);
    control("cfg_sfd", cfg_sfd);
    control("cfg_det", cfg_det);
    control("host_cir_rd", host_cir_rd);
    control("host_cir_chain", host_cir_chain);
    control("host_cir_addr", host_cir_addr);
    data("prdata", prdata);
    data("host_code", host_code);
    data("host_sfd_tbl", host_sfd_tbl);
    data("host_sts_key", host_sts_key);
    data("host_sts_iv", host_sts_iv);
    data("host_tx_buf_rdata", host_tx_buf_rdata);
  endtask

`elsif NVU_XSTART_SEQ
  localparam string Unit = "nvu_seq";

  wire [NVU_TIME_W-1:0] seq_time;
  wire [           3:0] seq_phase;
  wire                  seq_abort;
  wire                  seq_cfg_load;
  wire                  seq_tx_start;
  wire [NVU_LANE_W-1:0] seq_tx_lane;
  wire                  seq_rx_start;
  wire                  seq_rx_on;
  wire                  seq_frame_end;
  wire [          17:0] seq_evt;
  wire                  seq_res_open;
  wire                  seq_res_is_tx;
  wire                  seq_res_failed;
  wire [NVU_TIME_W-1:0] seq_tx_ts;
  wire [NVU_TIME_W-1:0] seq_rx_ts;
  wire [NVU_TIME_W-1:0] seq_rmarker;
  wire [NVU_TIME_W-1:0] seq_sts_ts;
  wire                  seq_ts_valid;
  wire                  seq_busy;
  wire                  seq_abandon;
  wire                  seq_sts_valid;
  wire                  seq_attack;
  wire                  afe_tx_en;
  wire                  afe_rx_en;

  nvu_seq dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .host_cmd_tx     ('0),
      .host_cmd_rx     ('0),
      .host_cmd_delayed('0),
      .host_cmd_abort  ('0),
      .cfg_prf         ('0),
      .cfg_code_len    ('0),
      .cfg_sfd_len     ('0),
      .cfg_sts_segs    ('0),
      .cfg_payload     ('0),
      .cfg_rate        ('0),
      .cfg_rearm       ('0),
      .cfg_psr         ('0),
      .cfg_dx_time     ('0),
      .cfg_tx_ant_dly  ('0),
      .cfg_rx_ant_dly  ('0),
      .cfg_pto         ('0),
      .cfg_sfdto       ('0),
      .cfg_fto         ('0),
      .cfg_cir_peak    ('0),
      .tx_busy         ('0),
      .tx_done         ('0),
      .acq_detect      ('0),
      .acq_peak_time   ('0),
      .sfd_commit      ('0),
      .sfd_confirm     ('0),
      .sfd_cancel      ('0),
      .sfd_rmarker     ('0),
      .cir_idle        ('0),
      .cir_dsp_done    ('0),
      .fp_done         ('0),
      .fp_index        ('0),
      .fp_sts_index    ('0),
      .fp_sts_trust    ('0),
      .cfg_sts_margin  ('0),
      .sfd_check_pend  ('0),
      .sfd_check_pass  ('0),
      .sfd_abandon     ('0),
      .sts_done        ('0),
      .dem_phr_valid   ('0),
      .dem_phr_err     ('0),
      .dem_done        ('0),
      .dem_pay_err     ('0),
      .cfo_slip        ('0),
      .cfo_slip_dir    ('0),
      .cfo_slip_lane   ('0),
      .cfo_drift_rx    ('0),
      .cfo_drift_sts   ('0),
      .cfo_drift_valid ('0),
      .seq_time        (seq_time),
      .seq_phase       (seq_phase),
      .seq_abort       (seq_abort),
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
      .seq_busy        (seq_busy),
      .seq_abandon     (seq_abandon),
      .seq_sts_valid   (seq_sts_valid),
      .seq_attack      (seq_attack),
      .afe_tx_en       (afe_tx_en),
      .afe_rx_en       (afe_rx_en)
  );

  task automatic sample_ports();
    control("seq_time", seq_time);
    control("seq_phase", seq_phase);
    control("seq_abort", seq_abort);
    control("seq_cfg_load", seq_cfg_load);
    control("seq_tx_start", seq_tx_start);
    control("seq_tx_lane", seq_tx_lane);
    control("seq_rx_start", seq_rx_start);
    control("seq_rx_on", seq_rx_on);
    control("seq_frame_end", seq_frame_end);
    control("seq_evt", seq_evt);
    control("seq_res_open", seq_res_open);
    control("seq_res_is_tx", seq_res_is_tx);
    control("seq_res_failed", seq_res_failed);
    control("seq_ts_valid", seq_ts_valid);
    control("seq_busy", seq_busy);
    control("seq_abandon", seq_abandon);
    control("seq_sts_valid", seq_sts_valid);
    control("seq_attack", seq_attack);
    control("afe_tx_en", afe_tx_en);
    control("afe_rx_en", afe_rx_en);
    data("seq_tx_ts", seq_tx_ts);
    data("seq_rx_ts", seq_rx_ts);
    data("seq_rmarker", seq_rmarker);
    data("seq_sts_ts", seq_sts_ts);
  endtask

`elsif NVU_XSTART_TX
  localparam string Unit = "nvu_tx";

  wire [2*NVU_LANES-1:0] tx_pulse;
  wire                   tx_busy;
  wire                   tx_done;
  wire                   tx_buf_rd;
  wire [ NVU_BUF_AW-1:0] tx_buf_addr;
  wire [            1:0] tx_sts_take;

  nvu_tx dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .seq_tx_start     ('0),
      .seq_tx_lane      ('0),
      .seq_abort        ('0),
      .seq_phase        ('0),
      .cfg_prf          ('0),
      .cfg_code_len     ('0),
      .cfg_sfd_len      ('0),
      .cfg_psr          ('0),
      .cfg_sts_segs     ('0),
      .cfg_payload      ('0),
      .cfg_rate         ('0),
      .cfg_tx_len       ('0),
      .host_code        ('0),
      .host_sfd_tbl     ('0),
      .sts_tx_bits      ('0),
      .sts_tx_valid     ('0),
      .host_tx_buf_rdata('0),
      .tx_pulse         (tx_pulse),
      .tx_busy          (tx_busy),
      .tx_done          (tx_done),
      .tx_buf_rd        (tx_buf_rd),
      .tx_buf_addr      (tx_buf_addr),
      .tx_sts_take      (tx_sts_take)
  );

  task automatic sample_ports();
    control("tx_pulse", tx_pulse);
    control("tx_busy", tx_busy);
    control("tx_done", tx_done);
    control("tx_buf_rd", tx_buf_rd);
    control("tx_buf_addr", tx_buf_addr);
    control("tx_sts_take", tx_sts_take);
  endtask

`elsif NVU_XSTART_RFE
  localparam string Unit = "nvu_rfe";

  wire [NVU_LANES*NVU_SMP_W-1:0] rfe_i;
  wire [NVU_LANES*NVU_SMP_W-1:0] rfe_q;
  wire                           rfe_valid;
  wire [          NVU_CYC_W-1:0] rfe_cyc;
  wire [         NVU_GAIN_W-1:0] rfe_gain;
  wire                           rfe_gain_step;
  wire [   NVU_GAIN_DELTA_W-1:0] rfe_gain_delta;
  wire [        NVU_COUNT_W-1:0] rfe_clip_cnt;
  wire [          NVU_NCO_W-1:0] rfe_nco_phase;
  wire [NVU_LANES*NVU_SMP_W-1:0] rfe_dly_i;
  wire [NVU_LANES*NVU_SMP_W-1:0] rfe_dly_q;
  wire                           rfe_dly_valid;
  wire [          NVU_CYC_W-1:0] rfe_dly_cyc;
  wire                           rfe_dly_slip;
  wire                           rfe_dly_slip_dir;
  wire [         NVU_LANE_W-1:0] rfe_dly_slip_lane;

  nvu_rfe dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .adc_i            ('0),
      .adc_q            ('0),
      .seq_time         ('0),
      .seq_phase        ('0),
      .seq_rx_start     ('0),
      .seq_rx_on        ('0),
      .seq_frame_end    ('0),
      .seq_abort        ('0),
      .acq_detect       ('0),
      .cfo_nco_word     ('0),
      .cfo_nco_load     ('0),
      .cfo_slip         ('0),
      .cfo_slip_dir     ('0),
      .cfo_slip_lane    ('0),
      .cfg_agc_en       ('0),
      .cfg_agc_init     ('0),
      .cfg_agc_high     ('0),
      .cfg_agc_low      ('0),
      .cfg_dc_shift     ('0),
      .rfe_i            (rfe_i),
      .rfe_q            (rfe_q),
      .rfe_valid        (rfe_valid),
      .rfe_cyc          (rfe_cyc),
      .rfe_gain         (rfe_gain),
      .rfe_gain_step    (rfe_gain_step),
      .rfe_gain_delta   (rfe_gain_delta),
      .rfe_clip_cnt     (rfe_clip_cnt),
      .rfe_nco_phase    (rfe_nco_phase),
      .rfe_dly_i        (rfe_dly_i),
      .rfe_dly_q        (rfe_dly_q),
      .rfe_dly_valid    (rfe_dly_valid),
      .rfe_dly_cyc      (rfe_dly_cyc),
      .rfe_dly_slip     (rfe_dly_slip),
      .rfe_dly_slip_dir (rfe_dly_slip_dir),
      .rfe_dly_slip_lane(rfe_dly_slip_lane)
  );

  task automatic sample_ports();
    control("rfe_valid", rfe_valid);
    control("rfe_cyc", rfe_cyc);
    control("rfe_gain", rfe_gain);
    control("rfe_gain_step", rfe_gain_step);
    control("rfe_gain_delta", rfe_gain_delta);
    control("rfe_clip_cnt", rfe_clip_cnt);
    control("rfe_dly_valid", rfe_dly_valid);
    control("rfe_dly_cyc", rfe_dly_cyc);
    control("rfe_dly_slip", rfe_dly_slip);
    control("rfe_dly_slip_dir", rfe_dly_slip_dir);
    control("rfe_dly_slip_lane", rfe_dly_slip_lane);
    data("rfe_i", rfe_i);
    data("rfe_q", rfe_q);
    data("rfe_nco_phase", rfe_nco_phase);
    data("rfe_dly_i", rfe_dly_i);
    data("rfe_dly_q", rfe_dly_q);
  endtask

`elsif NVU_XSTART_ACQ
  localparam string Unit = "nvu_acq";

  wire                            acq_detect;
  wire [          NVU_TIME_W-1:0] acq_peak_time;
  wire [      NVU_ACQ_SLOT_W-1:0] acq_slot;
  wire [NVU_LANES*NVU_CORR_W-1:0] acq_corr_i;
  wire [NVU_LANES*NVU_CORR_W-1:0] acq_corr_q;
  wire                            acq_corr_valid;
  wire [           NVU_CYC_W-1:0] acq_corr_cyc;
  wire [     NVU_ACQ_NOISE_W-1:0] acq_noise;

  nvu_acq dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .rfe_i_0         ('0),
      .rfe_q_0         ('0),
      .rfe_valid_0     ('0),
      .rfe_cyc_0       ('0),
      .rfe_gain_step_0 ('0),
      .rfe_gain_delta_0('0),
      .rfe_i_1         ('0),
      .rfe_q_1         ('0),
      .rfe_valid_1     ('0),
      .rfe_cyc_1       ('0),
      .rfe_gain_step_1 ('0),
      .rfe_gain_delta_1('0),
      .cfg_chain       ('0),
      .cfg_prf         ('0),
      .cfg_code_len    ('0),
      .cfg_acq_m       ('0),
      .cfg_acq_cfar    ('0),
      .host_code       ('0),
      .seq_phase       ('0),
      .seq_rx_start    ('0),
      .seq_abort       ('0),
      .acq_detect      (acq_detect),
      .acq_peak_time   (acq_peak_time),
      .acq_slot        (acq_slot),
      .acq_corr_i      (acq_corr_i),
      .acq_corr_q      (acq_corr_q),
      .acq_corr_valid  (acq_corr_valid),
      .acq_corr_cyc    (acq_corr_cyc),
      .acq_noise       (acq_noise)
  );

  task automatic sample_ports();
    control("acq_detect", acq_detect);
    control("acq_slot", acq_slot);
    control("acq_corr_valid", acq_corr_valid);
    control("acq_corr_cyc", acq_corr_cyc);
    data("acq_peak_time", acq_peak_time);
    data("acq_corr_i", acq_corr_i);
    data("acq_corr_q", acq_corr_q);
    data("acq_noise", acq_noise);
  endtask

`elsif NVU_XSTART_CIR
  localparam string Unit = "nvu_cir";

  wire [ 2*NVU_CIR_W-1:0] cir_host_rdata;
  wire                    cir_host_ready;
  wire                    cir_dsp_valid;
  wire [   NVU_TAP_W-1:0] cir_dsp_tap;
  wire [   NVU_CIR_W-1:0] cir_dsp_i;
  wire [   NVU_CIR_W-1:0] cir_dsp_q;
  wire                    cir_dsp_done;
  wire                    cir_dsp_buf;
  wire                    cir_idle;
  wire [NVU_ACCCNT_W-1:0] cir_acc_count;
  wire [NVU_ACCCNT_W-1:0] cir_skip_count;
  wire                    cir_sat;
  wire                    cir_pub_valid;
  wire                    cir_pub;
  wire                    cir_slip_defer;

  nvu_cir dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .seq_abort     ('0),
      .seq_phase     ('0),
      .rfe_i         ('0),
      .rfe_q         ('0),
      .rfe_valid     ('0),
      .rfe_cyc       ('0),
      .cfg_prf       ('0),
      .cfg_code_len  ('0),
      .cfg_cir_shift ('0),
      .host_code     ('0),
      .sfd_acc_start ('0),
      .sfd_acc_time  ('0),
      .sfd_acc_freeze('0),
      .sfd_acc_resume('0),
      .sfd_confirm   ('0),
      .sfd_cancel    ('0),
      .sfd_restart   ('0),
      .cfo_slip      ('0),
      .cfo_slip_dir  ('0),
      .cfo_slip_lane ('0),
      .fp_done       ('0),
      .host_pub_en   ('0),
      .host_cir_rd   ('0),
      .host_cir_addr ('0),
      .cir_host_rdata(cir_host_rdata),
      .cir_host_ready(cir_host_ready),
      .cir_dsp_valid (cir_dsp_valid),
      .cir_dsp_tap   (cir_dsp_tap),
      .cir_dsp_i     (cir_dsp_i),
      .cir_dsp_q     (cir_dsp_q),
      .cir_dsp_done  (cir_dsp_done),
      .cir_dsp_buf   (cir_dsp_buf),
      .cir_idle      (cir_idle),
      .cir_acc_count (cir_acc_count),
      .cir_skip_count(cir_skip_count),
      .cir_sat       (cir_sat),
      .cir_pub_valid (cir_pub_valid),
      .cir_pub       (cir_pub),
      .cir_slip_defer(cir_slip_defer)
  );

  task automatic sample_ports();
    control("cir_host_ready", cir_host_ready);
    control("cir_dsp_valid", cir_dsp_valid);
    control("cir_dsp_tap", cir_dsp_tap);
    control("cir_dsp_done", cir_dsp_done);
    control("cir_dsp_buf", cir_dsp_buf);
    control("cir_idle", cir_idle);
    control("cir_acc_count", cir_acc_count);
    control("cir_skip_count", cir_skip_count);
    control("cir_sat", cir_sat);
    control("cir_pub_valid", cir_pub_valid);
    control("cir_pub", cir_pub);
    control("cir_slip_defer", cir_slip_defer);
    data("cir_host_rdata", cir_host_rdata);
    data("cir_dsp_i", cir_dsp_i);
    data("cir_dsp_q", cir_dsp_q);
  endtask

`elsif NVU_XSTART_DEM
  localparam string Unit = "nvu_dem";

  wire [   NVU_SFD_TAP_AW-1:0] dem_tpl_addr;
  wire                         dem_phr_valid;
  wire                         dem_phr_err;
  wire                         dem_done;
  wire                         dem_pay_err;
  wire [    NVU_DEM_LEN_W-1:0] dem_rx_len;
  wire                         dem_rx_rate;
  wire [NVU_DEM_RS_DCNT_W-1:0] dem_rs_fixed;
  wire                         dem_buf_we;
  wire [       NVU_BUF_AW-1:0] dem_buf_addr;
  wire [       NVU_APB_DW-1:0] dem_buf_wdata;
  wire                         dem_phase_valid;
  wire [  NVU_DEM_PHASE_W-1:0] dem_phase_err;

  nvu_dem dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .seq_phase        ('0),
      .seq_abort        ('0),
      .seq_rx_start     ('0),
      .cfg_prf          ('0),
      .cfg_chain        ('0),
      .cfg_payload      ('0),
      .cfg_sts_segs     ('0),
      .host_code        ('0),
      .rfe_dly_i        ('0),
      .rfe_dly_q        ('0),
      .rfe_dly_valid    ('0),
      .rfe_dly_cyc      ('0),
      .rfe_dly_slip     ('0),
      .rfe_dly_slip_dir ('0),
      .rfe_dly_slip_lane('0),
      .sfd_commit       ('0),
      .sfd_confirm      ('0),
      .sfd_cancel       ('0),
      .sfd_rmarker      ('0),
      .sfd_rmarker_skip ('0),
      .cfo_res_live     ('0),
      .cfo_res_tpl      ('0),
      .cfo_res_valid    ('0),
      .dem_tpl_addr     (dem_tpl_addr),
      .sfd_tpl_data     ('0),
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

  task automatic sample_ports();
    control("dem_tpl_addr", dem_tpl_addr);
    control("dem_phr_valid", dem_phr_valid);
    control("dem_phr_err", dem_phr_err);
    control("dem_done", dem_done);
    control("dem_pay_err", dem_pay_err);
    control("dem_buf_we", dem_buf_we);
    control("dem_buf_addr", dem_buf_addr);
    control("dem_phase_valid", dem_phase_valid);
    data("dem_rx_len", dem_rx_len);
    data("dem_rx_rate", dem_rx_rate);
    data("dem_rs_fixed", dem_rs_fixed);
    data("dem_buf_wdata", dem_buf_wdata);
    data("dem_phase_err", dem_phase_err);
  endtask

`elsif NVU_XSTART_STS
  localparam string Unit = "nvu_sts";

  wire [                         1:0] sts_tx_bits;
  wire                                sts_tx_valid;
  wire                                sts_cir_valid;
  wire [           NVU_STS_TAP_W-1:0] sts_cir_tap;
  wire [NVU_CHAINS*NVU_STS_ACC_W-1:0] sts_cir_i;
  wire [NVU_CHAINS*NVU_STS_ACC_W-1:0] sts_cir_q;
  wire                                sts_done;
  wire                                sts_sat;
  wire                                sts_part_valid;
  wire [NVU_CHAINS*NVU_STS_ACC_W-1:0] sts_part_i;
  wire [NVU_CHAINS*NVU_STS_ACC_W-1:0] sts_part_q;
  wire                                sts_underrun;
  wire                                sts_busy;

  nvu_sts dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .seq_phase        ('0),
      .seq_abort        ('0),
      .seq_tx_start     ('0),
      .seq_rx_start     ('0),
      .cfg_prf          ('0),
      .cfg_sts_segs     ('0),
      .cfg_sts_offset   ('0),
      .cfg_sts_frame    ('0),
      .cfg_chain        ('0),
      .host_sts_key     ('0),
      .host_sts_iv      ('0),
      .tx_sts_take      ('0),
      .sts_tx_bits      (sts_tx_bits),
      .sts_tx_valid     (sts_tx_valid),
      .rfe_dly_i        ('0),
      .rfe_dly_q        ('0),
      .rfe_dly_valid    ('0),
      .rfe_dly_cyc      ('0),
      .rfe_dly_slip     ('0),
      .rfe_dly_slip_dir ('0),
      .rfe_dly_slip_lane('0),
      .sfd_confirm      ('0),
      .sfd_rmarker      ('0),
      .sfd_rmarker_skip ('0),
      .fp_sts_rd        ('0),
      .fp_sts_addr      ('0),
      .sts_cir_valid    (sts_cir_valid),
      .sts_cir_tap      (sts_cir_tap),
      .sts_cir_i        (sts_cir_i),
      .sts_cir_q        (sts_cir_q),
      .sts_done         (sts_done),
      .sts_sat          (sts_sat),
      .sts_part_valid   (sts_part_valid),
      .sts_part_i       (sts_part_i),
      .sts_part_q       (sts_part_q),
      .sts_underrun     (sts_underrun),
      .sts_busy         (sts_busy)
  );

  task automatic sample_ports();
    control("sts_tx_valid", sts_tx_valid);
    control("sts_cir_valid", sts_cir_valid);
    control("sts_cir_tap", sts_cir_tap);
    control("sts_done", sts_done);
    control("sts_sat", sts_sat);
    control("sts_part_valid", sts_part_valid);
    control("sts_underrun", sts_underrun);
    control("sts_busy", sts_busy);
    data("sts_tx_bits", sts_tx_bits);
    data("sts_cir_i", sts_cir_i);
    data("sts_cir_q", sts_cir_q);
    data("sts_part_i", sts_part_i);
    data("sts_part_q", sts_part_q);
  endtask

`elsif NVU_XSTART_CFO
  localparam string Unit = "nvu_cfo";

  wire [         NVU_NCO_W-1:0] cfo_nco_word;
  wire                          cfo_nco_load;
  wire                          cfo_coarse_done;
  wire                          cfo_slip;
  wire                          cfo_slip_dir;
  wire [        NVU_LANE_W-1:0] cfo_slip_lane;
  wire [    NVU_CFO_RATE_W-1:0] cfo_rate;
  wire [NVU_CFO_SLIP_CNT_W-1:0] cfo_slip_cnt;
  wire [     NVU_CFO_PPM_W-1:0] cfo_ppm;
  wire [         NVU_NCO_W-1:0] cfo_nco_end;
  wire [     NVU_CFO_REP_W-1:0] cfo_res_mean;
  wire [    NVU_CFO_SPAN_W-1:0] cfo_res_span;
  wire [     NVU_CFO_REP_W-1:0] cfo_res_sts;
  wire [    NVU_CFO_SPAN_W-1:0] cfo_span_sts;
  wire [     NVU_CFO_REP_W-1:0] cfo_res_tpl;
  wire                          cfo_res_valid;
  wire [     NVU_CFO_REP_W-1:0] cfo_res_live;
  wire [    NVU_TS_DRIFT_W-1:0] cfo_drift_rx;
  wire [    NVU_TS_DRIFT_W-1:0] cfo_drift_sts;
  wire                          cfo_drift_valid;

  nvu_cfo dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .seq_phase      ('0),
      .seq_abort      ('0),
      .seq_rx_start   ('0),
      .seq_frame_end  ('0),
      .cfg_prf        ('0),
      .cfg_code_len   ('0),
      .cfg_psr        ('0),
      .cfg_sts_segs   ('0),
      .cfg_nco_init   ('0),
      .cfg_cfo        ('0),
      .acq_detect     ('0),
      .rfe_dly_cyc    ('0),
      .sfd_proj_valid ('0),
      .sfd_proj_i     ('0),
      .sfd_proj_q     ('0),
      .sfd_proj_tpl   ('0),
      .sfd_acc_start  ('0),
      .sfd_acc_time   ('0),
      .sfd_acc_on     ('0),
      .sfd_acc_sym    ('0),
      .sfd_acc_neg    ('0),
      .sfd_acc_zero   ('0),
      .sfd_acc_wt     ('0),
      .sfd_commit     ('0),
      .sfd_confirm    ('0),
      .sfd_cancel     ('0),
      .sfd_restart    ('0),
      .sfd_rmarker    ('0),
      .sts_part_valid ('0),
      .sts_part_i     ('0),
      .sts_part_q     ('0),
      .dem_phase_valid('0),
      .dem_phase_err  ('0),
      .cfo_nco_word   (cfo_nco_word),
      .cfo_nco_load   (cfo_nco_load),
      .cfo_coarse_done(cfo_coarse_done),
      .cfo_slip       (cfo_slip),
      .cfo_slip_dir   (cfo_slip_dir),
      .cfo_slip_lane  (cfo_slip_lane),
      .cfo_slip_cnt   (cfo_slip_cnt),
      .cfo_rate       (cfo_rate),
      .cfo_ppm        (cfo_ppm),
      .cfo_nco_end    (cfo_nco_end),
      .cfo_res_mean   (cfo_res_mean),
      .cfo_res_span   (cfo_res_span),
      .cfo_res_sts    (cfo_res_sts),
      .cfo_span_sts   (cfo_span_sts),
      .cfo_res_tpl    (cfo_res_tpl),
      .cfo_res_valid  (cfo_res_valid),
      .cfo_res_live   (cfo_res_live),
      .cfo_drift_rx   (cfo_drift_rx),
      .cfo_drift_sts  (cfo_drift_sts),
      .cfo_drift_valid(cfo_drift_valid)
  );

  task automatic sample_ports();
    control("cfo_nco_word", cfo_nco_word);
    control("cfo_nco_load", cfo_nco_load);
    control("cfo_coarse_done", cfo_coarse_done);
    control("cfo_slip", cfo_slip);
    control("cfo_slip_dir", cfo_slip_dir);
    control("cfo_slip_lane", cfo_slip_lane);
    control("cfo_slip_cnt", cfo_slip_cnt);
    control("cfo_res_valid", cfo_res_valid);
    control("cfo_drift_valid", cfo_drift_valid);
    data("cfo_rate", cfo_rate);
    data("cfo_ppm", cfo_ppm);
    data("cfo_nco_end", cfo_nco_end);
    data("cfo_res_mean", cfo_res_mean);
    data("cfo_res_span", cfo_res_span);
    data("cfo_res_sts", cfo_res_sts);
    data("cfo_span_sts", cfo_span_sts);
    data("cfo_res_tpl", cfo_res_tpl);
    data("cfo_res_live", cfo_res_live);
    data("cfo_drift_rx", cfo_drift_rx);
    data("cfo_drift_sts", cfo_drift_sts);
  endtask

`elsif NVU_XSTART_FP
  localparam string Unit = "nvu_fp";

  wire                      fp_sts_rd;
  wire [ NVU_FP_STS_AW-1:0] fp_sts_addr;
  wire                      fp_done;
  wire [  NVU_TS_IDX_W-1:0] fp_index;
  wire [  NVU_FP_MAG_W-1:0] fp_amp;
  wire [  NVU_FP_MAG_W-1:0] fp_peak;
  wire [  NVU_FP_MAG_W-1:0] fp_noise;
  wire [NVU_FP_ANGLE_W-1:0] fp_pdoa;
  wire [  NVU_TS_IDX_W-1:0] fp_sts_index;
  wire                      fp_sts_trust;

  nvu_fp dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .seq_abort     ('0),
      .seq_phase     ('0),
      .cir_dsp_valid ('0),
      .cir_dsp_tap   ('0),
      .cir_dsp_i     ('0),
      .cir_dsp_q     ('0),
      .cir_dsp_done  ('0),
      .cir_dsp_buf   ('0),
      .sts_done      ('0),
      .sts_cir_i     ('0),
      .sts_cir_q     ('0),
      .cfo_res_span  ('0),
      .cfo_span_sts  ('0),
      .cfg_chain     ('0),
      .cfg_cir_peak  ('0),
      .cfg_cfo_scale ('0),
      .cfg_fp_noise  ('0),
      .cfg_fp_peak   ('0),
      .cfg_sts_segs  ('0),
      .cfg_sts_offset('0),
      .cfg_sts_pnr   ('0),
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

  task automatic sample_ports();
    control("fp_sts_rd", fp_sts_rd);
    control("fp_sts_addr", fp_sts_addr);
    control("fp_done", fp_done);
    control("fp_sts_trust", fp_sts_trust);
    data("fp_index", fp_index);
    data("fp_amp", fp_amp);
    data("fp_peak", fp_peak);
    data("fp_noise", fp_noise);
    data("fp_pdoa", fp_pdoa);
    data("fp_sts_index", fp_sts_index);
  endtask

`elsif NVU_XSTART_SFD
  localparam string Unit = "nvu_sfd";

  wire [   2*NVU_CIR_W-1:0] sfd_tpl_data;
  wire                      sfd_acc_start;
  wire [    NVU_SMPT_W-1:0] sfd_acc_time;
  wire                      sfd_acc_freeze;
  wire                      sfd_acc_resume;
  wire                      sfd_acc_on;
  wire                      sfd_commit;
  wire                      sfd_confirm;
  wire                      sfd_cancel;
  wire [    NVU_TIME_W-1:0] sfd_rmarker;
  wire                      sfd_proj_valid;
  wire [NVU_SFD_PROJ_W-1:0] sfd_proj_i;
  wire [NVU_SFD_PROJ_W-1:0] sfd_proj_q;
  wire                      sfd_proj_tpl;
  wire [  NVU_ACCCNT_W-1:0] sfd_acc_count;
  wire                      sfd_acc_sym;
  wire [   NVU_SFD_MAX-1:0] sfd_acc_neg;
  wire [   NVU_SFD_MAX-1:0] sfd_acc_zero;
  wire                      sfd_acc_wt;

  nvu_sfd dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .seq_phase      ('0),
      .seq_abort      ('0),
      .acq_detect     ('0),
      .acq_peak_time  ('0),
      .acq_slot       ('0),
      .acq_corr_i     ('0),
      .acq_corr_q     ('0),
      .acq_corr_valid ('0),
      .acq_corr_cyc   ('0),
      .cfo_coarse_done('0),
      .cfo_slip       ('0),
      .cfo_slip_dir   ('0),
      .cfo_slip_lane  ('0),
      .cfo_rate       ('0),
      .cfg_prf        ('0),
      .cfg_code_len   ('0),
      .cfg_sfd_len    ('0),
      .cfg_cir_peak   ('0),
      .cfg_sfd        ('0),
      .cfg_det        ('0),
      .cfg_acq_m      ('0),
      .host_sfd_tbl   ('0),
      .dem_tpl_addr   ('0),
      .sfd_tpl_data   (sfd_tpl_data),
      .sfd_acc_start  (sfd_acc_start),
      .sfd_acc_time   (sfd_acc_time),
      .sfd_acc_freeze (sfd_acc_freeze),
      .sfd_acc_resume (sfd_acc_resume),
      .sfd_acc_on     (sfd_acc_on),
      .sfd_commit     (sfd_commit),
      .sfd_confirm    (sfd_confirm),
      .sfd_cancel     (sfd_cancel),
      .sfd_rmarker    (sfd_rmarker),
      .sfd_proj_valid (sfd_proj_valid),
      .sfd_proj_i     (sfd_proj_i),
      .sfd_proj_q     (sfd_proj_q),
      .sfd_proj_tpl   (sfd_proj_tpl),
      .sfd_acc_count  (sfd_acc_count),
      .sfd_acc_sym    (sfd_acc_sym),
      .sfd_acc_neg    (sfd_acc_neg),
      .sfd_acc_zero   (sfd_acc_zero),
      .sfd_acc_wt     (sfd_acc_wt)
  );

  task automatic sample_ports();
    control("sfd_acc_start", sfd_acc_start);
    control("sfd_acc_freeze", sfd_acc_freeze);
    control("sfd_acc_resume", sfd_acc_resume);
    control("sfd_acc_on", sfd_acc_on);
    control("sfd_commit", sfd_commit);
    control("sfd_confirm", sfd_confirm);
    control("sfd_cancel", sfd_cancel);
    control("sfd_proj_valid", sfd_proj_valid);
    control("sfd_proj_tpl", sfd_proj_tpl);
    control("sfd_acc_count", sfd_acc_count);
    control("sfd_acc_sym", sfd_acc_sym);
    control("sfd_acc_neg", sfd_acc_neg);
    control("sfd_acc_zero", sfd_acc_zero);
    control("sfd_acc_wt", sfd_acc_wt);
    data("sfd_tpl_data", sfd_tpl_data);
    data("sfd_acc_time", sfd_acc_time);
    data("sfd_rmarker", sfd_rmarker);
    data("sfd_proj_i", sfd_proj_i);
    data("sfd_proj_q", sfd_proj_q);
  endtask

`elsif NVU_XSTART_TOP
  localparam string Unit = "nvu_top";

  wire [           NVU_APB_DW-1:0] prdata;
  wire                             pready;
  wire                             pslverr;
  wire                             irq;
  wire [NVU_CHAINS*NVU_GAIN_W-1:0] afe_gain;
  wire                             afe_rx_en;
  wire                             afe_tx_en;
  wire [NVU_LANES*NVU_PULSE_W-1:0] tx_pulse;

  nvu_top dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .paddr    ('0),
      .psel     ('0),
      .penable  ('0),
      .pwrite   ('0),
      .pwdata   ('0),
      .pstrb    ('0),
      .pprot    ('0),
      .prdata   (prdata),
      .pready   (pready),
      .pslverr  (pslverr),
      .irq      (irq),
      .adc_i    ('0),
      .adc_q    ('0),
      .afe_gain (afe_gain),
      .afe_rx_en(afe_rx_en),
      .afe_tx_en(afe_tx_en),
      .tx_pulse (tx_pulse)
  );

  task automatic sample_ports();
    control("pready", pready);
    control("pslverr", pslverr);
    control("irq", irq);
    control("afe_gain", afe_gain);
    control("afe_rx_en", afe_rx_en);
    control("afe_tx_en", afe_tx_en);
    control("tx_pulse", tx_pulse);
    data("prdata", prdata);
  endtask

`else
  localparam string Unit = "none";

  task automatic sample_ports();
  endtask
`endif

  // ==========================================================================
  // Port checks
  // ==========================================================================
  integer cycle = -1;
  integer control_ports = 0;
  integer error_count = 0;
  string  unknown_data = "";

  task automatic control(input string name, input [PortW-1:0] value);
    integer unknown_bits;
    control_ports++;
    if ($isunknown(value)) begin
      unknown_bits = 0;
      for (int bit_index = 0; bit_index < PortW; bit_index++) begin
        if ($isunknown(value[bit_index])) unknown_bits++;
      end
      error_count++;
      if (error_count <= 20)
        $display("TEST FAILED: %s: %s unknown in %0d bits, %0d cycles after reset", Unit, name,
                 unknown_bits, cycle);
    end
  endtask

  task automatic data(input string name, input [PortW-1:0] value);
    if (cycle == CheckCycles - 1 && $isunknown(value)) unknown_data = {unknown_data, " ", name};
  endtask

  // ==========================================================================
  // Reset from X
  // ==========================================================================
  // With +no_reset the reset stays high from X, which must fail the check.
  initial begin
    if (Unit == "none") $fatal(1, "no unit selected, define NVU_XSTART_<UNIT>");

    if ($test$plusargs("no_reset")) begin
      #3 rst_n = 1'b1;
    end else begin
      #3 rst_n = 1'b0;
      repeat (ResetCycles) @(posedge clk);
      @(negedge clk) rst_n = 1'b1;
    end

    for (cycle = 0; cycle < CheckCycles; cycle++) begin
      @(negedge clk);
      control_ports = 0;
      sample_ports();
    end

    if (unknown_data != "") $display("%s: data ports unknown at the end:%s", Unit, unknown_data);
    if (error_count != 0) begin
      $display("TEST FAILED: %s, %0d unknown control samples", Unit, error_count);
      $fatal(1, "x-start");
    end
    $display("%s: %0d control ports known for %0d cycles after reset", Unit, control_ports,
             CheckCycles);
    $display("TEST PASSED");
    $finish;
  end

endmodule
