// ============================================================================
// nvu_host_res.v : result set, hold, events and interrupt
// ============================================================================
module nvu_host_res (
    clk,
    rst_n,
    reg_wr,
    reg_wr_addr,
    reg_wdata,
    rd_addr,
    rd_data,
    busy_wr,
    err_set,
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
    dem_phr_valid,
    dem_phr_err,
    dem_pay_err,
    dem_rs_fixed,
    dem_rx_len,
    dem_rx_rate,
    host_hold,
    host_pub_en,
    irq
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

  // Register access
  input wire reg_wr;
  input wire [NVU_APB_AW-1:0] reg_wr_addr;
  input wire [NVU_EVT_W-1:0] reg_wdata;
  input wire [NVU_APB_AW-1:0] rd_addr;
  output reg [NVU_APB_DW-1:0] rd_data;

  // Host-side events and errors
  input wire busy_wr;
  input wire [NVU_ERR_W-1:0] err_set;

  // Sequencer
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

  // Detection check events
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
  input wire dem_phr_valid;
  input wire dem_phr_err;
  input wire dem_pay_err;
  input wire [NVU_HOST_RS_FIXED_W-1:0] dem_rs_fixed;
  input wire [NVU_HOST_RX_LEN_W-1:0] dem_rx_len;
  input wire dem_rx_rate;

  // Outputs
  output reg host_hold;
  output wire host_pub_en;
  output wire irq;

  // ==========================================================================
  // Hold
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_hold <= 1'b0;
    end else if (reg_wr && reg_wr_addr == NVU_REG_HOLD) begin
      host_hold <= reg_wdata[0];
    end
  end

  // ==========================================================================
  // Set ownership
  // ==========================================================================
  // The hold is judged in the cycle the sequencer opens a set. A dropped open also ends any
  // earlier ownership, so a late strobe can never reach an old set.
  reg  owner_q;

  wire open_taken = seq_res_open & ~host_hold;
  wire open_dropped = seq_res_open & host_hold;
  wire owner = open_taken | owner_q;

  assign host_pub_en = owner;
  wire                         take_ts = owner & seq_ts_valid;
  wire                         take_fp = owner & fp_done;
  wire                         take_sts = take_ts & seq_sts_valid;
  wire                         take_attack = take_ts & seq_attack;
  wire                         take_stats = owner & seq_frame_end;

  // The statistics are taken NVU_HOST_STAT_DLY cycles after the end, so that the clip counts
  // include the last port cycles still inside the front end. A new set cancels older takes.
  reg  [NVU_HOST_STAT_DLY-1:0] stats_dly_q;
  reg  [NVU_HOST_STAT_DLY-1:0] end_dly_q;
  wire                         take_stats_late = stats_dly_q[NVU_HOST_STAT_DLY-1];
  wire                         end_late = end_dly_q[NVU_HOST_STAT_DLY-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stats_dly_q <= {NVU_HOST_STAT_DLY{1'b0}};
      end_dly_q   <= {NVU_HOST_STAT_DLY{1'b0}};
    end else begin
      stats_dly_q <= {
        stats_dly_q[NVU_HOST_STAT_DLY-2:0] & {(NVU_HOST_STAT_DLY - 1) {~open_taken}}, take_stats
      };
      end_dly_q <= {end_dly_q[NVU_HOST_STAT_DLY-2:0], seq_frame_end};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_q <= 1'b0;
    end else if (seq_frame_end | open_dropped) begin
      owner_q <= 1'b0;
    end else if (open_taken) begin
      owner_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Result set
  // ==========================================================================
  reg [NVU_RES_NUM_W-1:0] res_num_q;
  reg                     res_is_tx_q;
  reg                     res_sfd_q;
  reg                     res_ts_valid_q;
  reg                     res_fp_valid_q;
  reg                     res_stats_valid_q;
  reg                     res_sts_valid_q;
  reg                     res_attack_q;
  reg                     res_failed_q;
  reg [   NVU_APB_DW-1:0] frame_cnt_q;
  reg [  NVU_COUNT_W-1:0] drop_cnt_q;

  // Set header
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_num_q         <= {NVU_RES_NUM_W{1'b0}};
      res_is_tx_q       <= 1'b0;
      res_sfd_q         <= 1'b0;
      res_ts_valid_q    <= 1'b0;
      res_fp_valid_q    <= 1'b0;
      res_stats_valid_q <= 1'b0;
      res_sts_valid_q   <= 1'b0;
      res_attack_q      <= 1'b0;
      res_failed_q      <= 1'b0;
    end else begin
      if (open_taken) begin
        res_num_q         <= res_num_q + 1'b1;
        res_is_tx_q       <= seq_res_is_tx;
        res_sfd_q         <= ~seq_res_is_tx & ~seq_res_failed;
        res_ts_valid_q    <= seq_res_is_tx | take_ts;
        res_fp_valid_q    <= take_fp;
        res_stats_valid_q <= 1'b0;
        res_sts_valid_q   <= take_sts;
        res_attack_q      <= take_attack;
        res_failed_q      <= seq_res_failed;
      end else begin
        res_ts_valid_q    <= res_ts_valid_q | take_ts;
        res_fp_valid_q    <= res_fp_valid_q | take_fp;
        res_stats_valid_q <= res_stats_valid_q | take_stats_late;
        res_sts_valid_q   <= res_sts_valid_q | take_sts;
        res_attack_q      <= res_attack_q | take_attack;
        res_failed_q      <= res_failed_q | (take_stats & seq_res_failed);
      end
    end
  end

  // Counters
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_cnt_q <= {NVU_APB_DW{1'b0}};
      drop_cnt_q  <= {NVU_COUNT_W{1'b0}};
    end else begin
      if (seq_frame_end) begin
        frame_cnt_q <= frame_cnt_q + 1'b1;
      end

      if (open_dropped) begin
        drop_cnt_q <= drop_cnt_q + 1'b1;
      end
    end
  end

  // Timestamps
  reg [NVU_TIME_W-1:0] tx_ts_q;
  reg [NVU_TIME_W-1:0] rx_ts_q;
  reg [NVU_TIME_W-1:0] rmarker_q;
  reg [NVU_TIME_W-1:0] sts_ts_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_ts_q   <= {NVU_TIME_W{1'b0}};
      rx_ts_q   <= {NVU_TIME_W{1'b0}};
      rmarker_q <= {NVU_TIME_W{1'b0}};
      sts_ts_q  <= {NVU_TIME_W{1'b0}};
    end else begin
      if (open_taken & seq_res_is_tx) begin
        tx_ts_q <= seq_tx_ts;
      end

      if (take_ts) begin
        rx_ts_q   <= seq_rx_ts;
        rmarker_q <= seq_rmarker;
        sts_ts_q  <= seq_sts_ts;
      end
    end
  end

  // First path, rounded half up to 1/128 sample and limited to the register
  localparam integer INDEX_SUM_W = NVU_TS_IDX_W + 1;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [NVU_HOST_INDEX_W-1:0] index_round;
    input [NVU_TS_IDX_W-1:0] index;
    reg [INDEX_SUM_W-1:0] sum;
    begin
      sum = {1'b0, index} + {{(INDEX_SUM_W - NVU_TS_XFRAC) {1'b0}}, 1'b1, {(NVU_TS_XFRAC - 1) {1'b0}}};
      if (|sum[INDEX_SUM_W-1:NVU_TS_XFRAC+NVU_HOST_INDEX_W]) begin
        index_round = {NVU_HOST_INDEX_W{1'b1}};
      end else begin
        index_round = sum[NVU_TS_XFRAC+:NVU_HOST_INDEX_W];
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  reg [NVU_HOST_INDEX_W-1:0] fp_index_q;
  reg [NVU_HOST_INDEX_W-1:0] sts_fp_index_q;
  reg [NVU_HOST_INDEX_W-1:0] sts_fp_pend_q;
  reg [  NVU_HOST_AMP_W-1:0] fp_amp_q;
  reg [  NVU_HOST_AMP_W-1:0] peak_amp_q;
  reg [  NVU_HOST_AMP_W-1:0] noise_q;
  reg [ NVU_HOST_PDOA_W-1:0] pdoa_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fp_index_q     <= {NVU_HOST_INDEX_W{1'b0}};
      sts_fp_index_q <= {NVU_HOST_INDEX_W{1'b0}};
      sts_fp_pend_q  <= {NVU_HOST_INDEX_W{1'b0}};
      fp_amp_q       <= {NVU_HOST_AMP_W{1'b0}};
      peak_amp_q     <= {NVU_HOST_AMP_W{1'b0}};
      noise_q        <= {NVU_HOST_AMP_W{1'b0}};
      pdoa_q         <= {NVU_HOST_PDOA_W{1'b0}};
    end else begin
      // The STS index waits for the agreement, which comes with the timestamps
      if (take_fp) begin
        fp_index_q    <= index_round(fp_index);
        sts_fp_pend_q <= index_round(fp_sts_index);
        fp_amp_q      <= fp_amp;
        peak_amp_q    <= fp_peak;
        noise_q       <= fp_noise;
        pdoa_q        <= fp_pdoa;
      end

      if (take_sts) begin
        sts_fp_index_q <= sts_fp_pend_q;
      end
    end
  end

  // Gain steps per chain, counted from one take point to the next. A re-arm loads the
  // configuration in the cycle of the end, so the count is cleared at the take point instead.
  reg [NVU_CHAINS*NVU_HOST_STEP_W-1:0] step_cnt_q;

  genvar chain;
  generate
    for (chain = 0; chain < NVU_CHAINS; chain = chain + 1) begin : g_steps
      wire [NVU_HOST_STEP_W-1:0] count = step_cnt_q[chain*NVU_HOST_STEP_W+:NVU_HOST_STEP_W];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          step_cnt_q[chain*NVU_HOST_STEP_W+:NVU_HOST_STEP_W] <= {NVU_HOST_STEP_W{1'b0}};
        end else if (end_late) begin
          step_cnt_q[chain*NVU_HOST_STEP_W+:NVU_HOST_STEP_W] <= {NVU_HOST_STEP_W{1'b0}};
        end else if (rfe_gain_step[chain] && count != {NVU_HOST_STEP_W{1'b1}}) begin
          step_cnt_q[chain*NVU_HOST_STEP_W+:NVU_HOST_STEP_W] <= count + 1'b1;
        end
      end
    end
  endgenerate

  // Re-centres and abandons of the operation, closed at its end
  reg [NVU_DET_COUNT_W-1:0] recentre_cnt_q;
  reg [NVU_DET_COUNT_W-1:0] abandon_cnt_q;
  reg [NVU_DET_COUNT_W-1:0] recentre_end_q;
  reg [NVU_DET_COUNT_W-1:0] abandon_end_q;

  wire [NVU_DET_COUNT_W-1:0] recentre_now = recentre_cnt_q +
      {{(NVU_DET_COUNT_W - 1) {1'b0}}, sfd_restart & ~&recentre_cnt_q};
  wire [NVU_DET_COUNT_W-1:0] abandon_now = abandon_cnt_q +
      {{(NVU_DET_COUNT_W - 1) {1'b0}}, seq_abandon & ~&abandon_cnt_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recentre_cnt_q <= {NVU_DET_COUNT_W{1'b0}};
      abandon_cnt_q  <= {NVU_DET_COUNT_W{1'b0}};
      recentre_end_q <= {NVU_DET_COUNT_W{1'b0}};
      abandon_end_q  <= {NVU_DET_COUNT_W{1'b0}};
    end else if (seq_frame_end) begin
      recentre_cnt_q <= {NVU_DET_COUNT_W{1'b0}};
      abandon_cnt_q  <= {NVU_DET_COUNT_W{1'b0}};
      recentre_end_q <= recentre_now;
      abandon_end_q  <= abandon_now;
    end else begin
      recentre_cnt_q <= recentre_now;
      abandon_cnt_q  <= abandon_now;
    end
  end

  // Frame-end statistics
  reg [              NVU_ACCCNT_W-1:0] acc_count_q;
  reg [              NVU_ACCCNT_W-1:0] skip_count_q;
  reg [            NVU_HOST_PPM_W-1:0] cfo_ppm_q;
  reg [                 NVU_NCO_W-1:0] cfo_nco_q;
  reg [           NVU_HOST_SLIP_W-1:0] slips_q;
  reg [     NVU_CHAINS*NVU_GAIN_W-1:0] gain_q;
  reg [NVU_CHAINS*NVU_HOST_STEP_W-1:0] steps_q;
  reg [    NVU_CHAINS*NVU_COUNT_W-1:0] clip_q;
  reg [                NVU_CHAINS-1:0] cir_sat_q;
  reg                                  sts_sat_q;
  reg [         NVU_HOST_RX_LEN_W-1:0] rx_len_q;
  reg                                  rx_rate_q;
  reg                                  rx_phr_q;
  reg                                  rx_phr_err_q;
  reg                                  rx_pay_err_q;
  reg [       NVU_HOST_RS_FIXED_W-1:0] rs_fixed_q;
  reg [            NVU_HOST_AMP_W-1:0] acq_noise_q;
  reg [           NVU_DET_COUNT_W-1:0] recentre_q;
  reg [           NVU_DET_COUNT_W-1:0] abandon_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_count_q  <= {NVU_ACCCNT_W{1'b0}};
      skip_count_q <= {NVU_ACCCNT_W{1'b0}};
      cfo_ppm_q    <= {NVU_HOST_PPM_W{1'b0}};
      cfo_nco_q    <= {NVU_NCO_W{1'b0}};
      slips_q      <= {NVU_HOST_SLIP_W{1'b0}};
      gain_q       <= {(NVU_CHAINS * NVU_GAIN_W) {1'b0}};
      steps_q      <= {(NVU_CHAINS * NVU_HOST_STEP_W) {1'b0}};
      clip_q       <= {(NVU_CHAINS * NVU_COUNT_W) {1'b0}};
      cir_sat_q    <= {NVU_CHAINS{1'b0}};
      sts_sat_q    <= 1'b0;
      rx_len_q     <= {NVU_HOST_RX_LEN_W{1'b0}};
      rx_rate_q    <= 1'b0;
      rx_phr_q     <= 1'b0;
      rx_phr_err_q <= 1'b0;
      rx_pay_err_q <= 1'b0;
      rs_fixed_q   <= {NVU_HOST_RS_FIXED_W{1'b0}};
      acq_noise_q  <= {NVU_HOST_AMP_W{1'b0}};
      recentre_q   <= {NVU_DET_COUNT_W{1'b0}};
      abandon_q    <= {NVU_DET_COUNT_W{1'b0}};
    end else if (take_stats_late & ~open_taken) begin
      // The SFD and CIR counts hold an earlier frame's values until the next accumulation, so a
      // set without a confirmed SFD takes zero instead.
      acc_count_q  <= res_sfd_q ? sfd_acc_count : {NVU_ACCCNT_W{1'b0}};
      skip_count_q <= res_sfd_q ? cir_skip_count : {NVU_ACCCNT_W{1'b0}};
      cfo_ppm_q    <= cfo_ppm;
      cfo_nco_q    <= cfo_nco_word;
      slips_q      <= cfo_slip_cnt;
      gain_q       <= rfe_gain;
      steps_q      <= step_cnt_q;
      clip_q       <= rfe_clip_cnt;
      cir_sat_q    <= cir_sat;
      sts_sat_q    <= sts_cir_sat;
      rx_len_q     <= dem_rx_len;
      rx_rate_q    <= dem_rx_rate;
      rx_phr_q     <= dem_phr_valid;
      rx_phr_err_q <= dem_phr_err;
      rx_pay_err_q <= dem_pay_err;
      rs_fixed_q   <= dem_rs_fixed;
      acq_noise_q  <= acq_noise;
      recentre_q   <= recentre_end_q;
      abandon_q    <= abandon_end_q;
    end
  end

  // ==========================================================================
  // Events and errors
  // ==========================================================================
  // The end events and PAY_ERR are held back to the take point, so that an interrupt handler
  // finds STATS_VALID set with them. ABORTED is not, because it must come within the abort bound.
  localparam [NVU_EVT_W-1:0] END_EVT = (1 << NVU_EVT_TX_DONE) | (1 << NVU_EVT_RX_DONE) |
      (1 << NVU_EVT_PTO) | (1 << NVU_EVT_SFDTO) | (1 << NVU_EVT_FTO) | (1 << NVU_EVT_SFD_FAIL) |
      (1 << NVU_EVT_PHR_ERR);

  reg [NVU_HOST_STAT_DLY*NVU_EVT_W-1:0] end_evt_q;
  reg pay_err_q;
  wire [NVU_EVT_W-1:0] end_evt_late = end_evt_q[(NVU_HOST_STAT_DLY-1)*NVU_EVT_W+:NVU_EVT_W];
  wire pay_err_any = pay_err_q | seq_evt[NVU_EVT_PAY_ERR];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_evt_q <= {(NVU_HOST_STAT_DLY * NVU_EVT_W) {1'b0}};
      pay_err_q <= 1'b0;
    end else begin
      end_evt_q <= {end_evt_q[(NVU_HOST_STAT_DLY-1)*NVU_EVT_W-1:0], seq_evt & END_EVT};
      pay_err_q <= pay_err_any & ~end_late;
    end
  end

  // DROPPED is raised here, where the hold is judged, and the sequencer's own copy is ignored.
  reg [NVU_EVT_W-1:0] pend_q;
  reg [NVU_EVT_W-1:0] irq_en_q;
  reg [NVU_ERR_W-1:0] err_q;
  reg [NVU_EVT_W-1:0] host_evt;

  always @(*) begin
    host_evt                   = (seq_evt & ~END_EVT) | end_evt_late;
    host_evt[NVU_EVT_PAY_ERR]  = end_late & pay_err_any;
    host_evt[NVU_EVT_DROPPED]  = open_dropped;
    host_evt[NVU_EVT_TS_READY] = seq_evt[NVU_EVT_TS_READY] & owner;
    host_evt[NVU_EVT_BUSY_WR]  = seq_evt[NVU_EVT_BUSY_WR] | busy_wr;
    host_evt[NVU_EVT_CIR_PUB]  = seq_evt[NVU_EVT_CIR_PUB] | cir_pub;
  end

  wire                 pend_clear = reg_wr && reg_wr_addr == NVU_REG_IRQ_PEND;
  wire                 err_clear = reg_wr && reg_wr_addr == NVU_REG_ERR;
  wire [NVU_EVT_W-1:0] pend_w1c = pend_clear ? reg_wdata : {NVU_EVT_W{1'b0}};
  wire [NVU_ERR_W-1:0] err_w1c = err_clear ? reg_wdata[NVU_ERR_W-1:0] : {NVU_ERR_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q   <= {NVU_EVT_W{1'b0}};
      irq_en_q <= {NVU_EVT_W{1'b0}};
      err_q    <= {NVU_ERR_W{1'b0}};
    end else begin
      pend_q <= (pend_q & ~pend_w1c) | host_evt;
      err_q  <= (err_q & ~err_w1c) | err_set;
      if (reg_wr && reg_wr_addr == NVU_REG_IRQ_EN) begin
        irq_en_q <= reg_wdata;
      end
    end
  end

  assign irq = |(pend_q & irq_en_q);

  // ==========================================================================
  // Read back
  // ==========================================================================
  always @(*) begin
    rd_data = {NVU_APB_DW{1'b0}};
    case (rd_addr)
      NVU_REG_HOLD:         rd_data[0] = host_hold;
      NVU_REG_IRQ_PEND:     rd_data[NVU_EVT_W-1:0] = pend_q;
      NVU_REG_IRQ_EN:       rd_data[NVU_EVT_W-1:0] = irq_en_q;
      NVU_REG_ERR:          rd_data[NVU_ERR_W-1:0] = err_q;
      NVU_REG_RES_FRAME: begin
        rd_data[NVU_RES_NUM_LSB+:NVU_RES_NUM_W] = res_num_q;
        rd_data[NVU_RES_IS_TX]                  = res_is_tx_q;
        rd_data[NVU_RES_TS_VALID]               = res_ts_valid_q;
        rd_data[NVU_RES_FP_VALID]               = res_fp_valid_q;
        rd_data[NVU_RES_STATS_VALID]            = res_stats_valid_q;
        rd_data[NVU_RES_STS_VALID]              = res_sts_valid_q;
        rd_data[NVU_RES_ATTACK]                 = res_attack_q;
        rd_data[NVU_RES_FAILED]                 = res_failed_q;
      end
      NVU_REG_TX_TS_LO:     rd_data = tx_ts_q[NVU_APB_DW-1:0];
      NVU_REG_TX_TS_HI:     rd_data[NVU_HOST_TS_HI_W-1:0] = tx_ts_q[NVU_TIME_W-1:NVU_APB_DW];
      NVU_REG_RX_TS_LO:     rd_data = rx_ts_q[NVU_APB_DW-1:0];
      NVU_REG_RX_TS_HI:     rd_data[NVU_HOST_TS_HI_W-1:0] = rx_ts_q[NVU_TIME_W-1:NVU_APB_DW];
      NVU_REG_RMARKER_LO:   rd_data = rmarker_q[NVU_APB_DW-1:0];
      NVU_REG_RMARKER_HI:   rd_data[NVU_HOST_TS_HI_W-1:0] = rmarker_q[NVU_TIME_W-1:NVU_APB_DW];
      NVU_REG_STS_TS_LO:    rd_data = sts_ts_q[NVU_APB_DW-1:0];
      NVU_REG_STS_TS_HI:    rd_data[NVU_HOST_TS_HI_W-1:0] = sts_ts_q[NVU_TIME_W-1:NVU_APB_DW];
      NVU_REG_FP_INDEX:     rd_data[NVU_HOST_INDEX_W-1:0] = fp_index_q;
      NVU_REG_STS_FP_INDEX: rd_data[NVU_HOST_INDEX_W-1:0] = sts_fp_index_q;
      NVU_REG_FP_AMP:       rd_data[NVU_HOST_AMP_W-1:0] = fp_amp_q;
      NVU_REG_PEAK_AMP:     rd_data[NVU_HOST_AMP_W-1:0] = peak_amp_q;
      NVU_REG_NOISE:        rd_data[NVU_HOST_AMP_W-1:0] = noise_q;
      NVU_REG_ACC_COUNT: begin
        rd_data[NVU_ACCCNT_W-1:0]               = acc_count_q;
        rd_data[NVU_ACC_SKIP_LSB+:NVU_ACCCNT_W] = skip_count_q;
      end
      NVU_REG_PDOA:         rd_data[NVU_HOST_PDOA_W-1:0] = pdoa_q;
      NVU_REG_CFO_PPM:      rd_data = cfo_ppm_q;
      NVU_REG_CFO_NCO:      rd_data[NVU_NCO_W-1:0] = cfo_nco_q;
      NVU_REG_SLIPS:        rd_data[NVU_HOST_SLIP_W-1:0] = slips_q;
      NVU_REG_AGC_STAT: begin
        rd_data[NVU_GAIN_W-1:0]                      = gain_q[NVU_GAIN_W-1:0];
        rd_data[NVU_AGC_GAIN1_LSB+:NVU_GAIN_W]       = gain_q[NVU_GAIN_W+:NVU_GAIN_W];
        rd_data[NVU_AGC_STEPS0_LSB+:NVU_HOST_STEP_W] = steps_q[NVU_HOST_STEP_W-1:0];
        rd_data[NVU_AGC_STEPS1_LSB+:NVU_HOST_STEP_W] = steps_q[NVU_HOST_STEP_W+:NVU_HOST_STEP_W];
      end
      NVU_REG_CLIP_CNT:     rd_data = clip_q;
      NVU_REG_CIR_STAT: begin
        rd_data[NVU_CHAINS-1:0]   = cir_sat_q;
        rd_data[NVU_CIR_STAT_STS] = sts_sat_q;
      end
      NVU_REG_FRAME_CNT:    rd_data = frame_cnt_q;
      NVU_REG_DROP_CNT:     rd_data[NVU_COUNT_W-1:0] = drop_cnt_q;
      NVU_REG_RX_INFO: begin
        rd_data[NVU_HOST_RX_LEN_W-1:0] = rx_len_q;
        rd_data[NVU_RX_INFO_RATE]      = rx_rate_q;
        rd_data[NVU_RX_INFO_PHR]       = rx_phr_q;
        rd_data[NVU_RX_INFO_PHR_ERR]   = rx_phr_err_q;
        rd_data[NVU_RX_INFO_PAY_ERR]   = rx_pay_err_q;
      end
      NVU_REG_RS_CORR:      rd_data[NVU_HOST_RS_FIXED_W-1:0] = rs_fixed_q;
      NVU_REG_ACQ_NOISE:    rd_data[NVU_HOST_AMP_W-1:0] = acq_noise_q;
      NVU_REG_DET_STAT: begin
        rd_data[NVU_DET_RECENTRE_LSB+:NVU_DET_COUNT_W] = recentre_q;
        rd_data[NVU_DET_ABANDON_LSB+:NVU_DET_COUNT_W]  = abandon_q;
      end
      default:              rd_data = {NVU_APB_DW{1'b0}};
    endcase
  end

endmodule
