// ============================================================================
// nvu_host_cfg.v : shadow, committed and active configuration
// ============================================================================
module nvu_host_cfg (
    clk,
    rst_n,
    reg_wr,
    reg_wr_addr,
    reg_wdata,
    acc_blocked,
    rd_addr,
    rd_data,
    seq_cfg_load,
    host_cmd_tx,
    host_cmd_rx,
    host_cmd_delayed,
    host_cmd_abort,
    dirty,
    cmd_refused,
    key_refused,
    table_refused,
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
    host_sts_iv
);

  // Shared constants, most of them used by other units
  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;
  input wire reg_wr;
  input wire [NVU_APB_AW-1:0] reg_wr_addr;
  input wire [NVU_APB_DW-1:0] reg_wdata;
  input wire acc_blocked;
  input wire [NVU_APB_AW-1:0] rd_addr;
  output reg [NVU_APB_DW-1:0] rd_data;
  input wire seq_cfg_load;
  output reg host_cmd_tx;
  output reg host_cmd_rx;
  output reg host_cmd_delayed;
  output reg host_cmd_abort;
  output reg dirty;
  output wire cmd_refused;
  output wire key_refused;
  output wire table_refused;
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
  output wire [127:0] host_sts_key;
  output wire [127:0] host_sts_iv;

  localparam integer DX_W = NVU_TIME_W - NVU_SUB_W;
  localparam integer DX_LO_W = NVU_APB_DW - NVU_SUB_W;
  localparam integer DX_HI_W = NVU_TIME_W - NVU_APB_DW;
  localparam integer CFO_CFG_W = NVU_CFO_HOLD_BIT + 1;
  localparam integer SFD_CFG_W = NVU_SFD_SOFT_LSB + NVU_SFD_SOFT_W;
  localparam integer DET_CFG_W = NVU_DET_SYMS_LSB + NVU_DET_SYMS_W;

  // ==========================================================================
  // Packed set layout
  // ==========================================================================
  // The shadow, committed and active sets share one packed layout so that a commit or a load is
  // a single register copy.
  localparam integer CFG_W = NVU_MODE_W + NVU_PSR_W + DX_W + 2 * NVU_ANT_DLY_W +
      3 * NVU_TIMEOUT_W + NVU_NCO_W + 1 + NVU_GAIN_W + 2 * NVU_AGC_LEVEL_W + NVU_DC_SHIFT_W +
      NVU_M_W + NVU_ACQ_CFAR_W + NVU_TAP_W + NVU_CIR_SHIFT_W + 2 * NVU_FP_FIELD_W +
      NVU_STS_OFFSET_W + NVU_STS_MARGIN_W + NVU_STS_PNR_W + NVU_APB_DW + NVU_TX_LEN_W +
      CFO_CFG_W + SFD_CFG_W + DET_CFG_W;

  // Reset values
  localparam [NVU_PSR_W-1:0] PSR_RESET = 13'd64;
  localparam [NVU_GAIN_W-1:0] AGC_INIT_RESET = 5'd16;
  localparam [NVU_AGC_LEVEL_W-1:0] AGC_HIGH_RESET = 7'h57;
  localparam [NVU_AGC_LEVEL_W-1:0] AGC_LOW_RESET = 7'h18;
  localparam [NVU_DC_SHIFT_W-1:0] DC_SHIFT_RESET = 4'd8;
  localparam [NVU_M_W-1:0] ACQ_M_RESET = 5'd8;
  localparam [NVU_ACQ_CFAR_W-1:0] ACQ_CFAR_RESET = 8'h40;
  localparam [NVU_TAP_W-1:0] CIR_PEAK_RESET = 9'd32;
  localparam [NVU_CIR_SHIFT_W-1:0] CIR_SHIFT_RESET = 4'd0;
  localparam [NVU_FP_FIELD_W-1:0] FP_NOISE_RESET = 8'h30;
  localparam [NVU_FP_FIELD_W-1:0] FP_PEAK_RESET = 8'h40;
  localparam [NVU_STS_OFFSET_W-1:0] STS_OFFSET_RESET = 8'hF0;
  localparam [NVU_STS_MARGIN_W-1:0] STS_MARGIN_RESET = 8'h20;
  localparam [NVU_STS_PNR_W-1:0] STS_PNR_RESET = 8'hA0;

  localparam [CFG_W-1:0] CFG_RESET = {
    {NVU_MODE_W{1'b0}},
    PSR_RESET,
    {DX_W{1'b0}},
    {(2 * NVU_ANT_DLY_W) {1'b0}},
    {(3 * NVU_TIMEOUT_W) {1'b0}},
    {NVU_NCO_W{1'b0}},
    1'b0,
    AGC_INIT_RESET,
    AGC_HIGH_RESET,
    AGC_LOW_RESET,
    DC_SHIFT_RESET,
    ACQ_M_RESET,
    ACQ_CFAR_RESET,
    CIR_PEAK_RESET,
    CIR_SHIFT_RESET,
    FP_NOISE_RESET,
    FP_PEAK_RESET,
    STS_OFFSET_RESET,
    STS_MARGIN_RESET,
    STS_PNR_RESET,
    {NVU_APB_DW{1'b0}},
    {NVU_TX_LEN_W{1'b0}},
    {CFO_CFG_W{1'b0}},
    {SFD_CFG_W{1'b0}},
    {DET_CFG_W{1'b0}}
  };

  // ==========================================================================
  // Shadow set
  // ==========================================================================
  reg [NVU_MODE_W-1:0] mode_q;
  reg [NVU_PSR_W-1:0] psr_q;
  reg [DX_LO_W-1:0] dx_lo_q;
  reg [DX_HI_W-1:0] dx_hi_q;
  reg [NVU_APB_DW-1:0] ant_dly_q;
  reg [NVU_TIMEOUT_W-1:0] pto_q;
  reg [NVU_TIMEOUT_W-1:0] sfdto_q;
  reg [NVU_TIMEOUT_W-1:0] fto_q;
  reg [NVU_NCO_W-1:0] nco_init_q;
  reg agc_en_q;
  reg [NVU_GAIN_W-1:0] agc_init_q;
  reg [NVU_AGC_LEVEL_W-1:0] agc_high_q;
  reg [NVU_AGC_LEVEL_W-1:0] agc_low_q;
  reg [NVU_DC_SHIFT_W-1:0] dc_shift_q;
  reg [NVU_M_W-1:0] acq_m_q;
  reg [NVU_ACQ_CFAR_W-1:0] acq_cfar_q;
  reg [NVU_TAP_W-1:0] cir_peak_q;
  reg [NVU_CIR_SHIFT_W-1:0] cir_shift_q;
  reg [NVU_FP_FIELD_W-1:0] fp_noise_q;
  reg [NVU_FP_FIELD_W-1:0] fp_peak_q;
  reg [NVU_STS_OFFSET_W-1:0] sts_offset_q;
  reg [NVU_STS_MARGIN_W-1:0] sts_margin_q;
  reg [NVU_STS_PNR_W-1:0] sts_pnr_q;
  reg [NVU_APB_DW-1:0] sts_frame_q;
  reg [NVU_TX_LEN_W-1:0] tx_len_q;
  reg [CFO_CFG_W-1:0] cfo_q;
  reg [SFD_CFG_W-1:0] sfd_q;
  reg [DET_CFG_W-1:0] det_q;

  wire [CFG_W-1:0] shadow_set = {
    mode_q,
    psr_q,
    dx_hi_q,
    dx_lo_q,
    ant_dly_q,
    pto_q,
    sfdto_q,
    fto_q,
    nco_init_q,
    agc_en_q,
    agc_init_q,
    agc_high_q,
    agc_low_q,
    dc_shift_q,
    acq_m_q,
    acq_cfar_q,
    cir_peak_q,
    cir_shift_q,
    fp_noise_q,
    fp_peak_q,
    sts_offset_q,
    sts_margin_q,
    sts_pnr_q,
    sts_frame_q,
    tx_len_q,
    cfo_q,
    sfd_q,
    det_q
  };

  wire ctrl_wr = reg_wr & (reg_wr_addr == NVU_REG_CTRL);
  wire commit = ctrl_wr & reg_wdata[NVU_CTRL_COMMIT];
  wire shadow_wr = reg_wr & (reg_wr_addr >= NVU_REG_MODE) & (reg_wr_addr <= NVU_REG_DET_CFG);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      {mode_q, psr_q, dx_hi_q, dx_lo_q, ant_dly_q, pto_q, sfdto_q, fto_q, nco_init_q, agc_en_q,
       agc_init_q, agc_high_q, agc_low_q, dc_shift_q, acq_m_q, acq_cfar_q, cir_peak_q, cir_shift_q,
       fp_noise_q, fp_peak_q, sts_offset_q, sts_margin_q, sts_pnr_q, sts_frame_q, tx_len_q, cfo_q,
       sfd_q, det_q} <= CFG_RESET;
    end else if (reg_wr) begin
      case (reg_wr_addr)
        NVU_REG_MODE:       mode_q <= reg_wdata[NVU_MODE_W-1:0];
        NVU_REG_PSR:        psr_q <= reg_wdata[NVU_PSR_W-1:0];
        NVU_REG_DX_TIME_LO: dx_lo_q <= reg_wdata[NVU_APB_DW-1:NVU_SUB_W];
        NVU_REG_DX_TIME_HI: dx_hi_q <= reg_wdata[DX_HI_W-1:0];
        NVU_REG_ANT_DLY:    ant_dly_q <= reg_wdata;
        NVU_REG_PTO:        pto_q <= reg_wdata;
        NVU_REG_SFDTO:      sfdto_q <= reg_wdata;
        NVU_REG_FTO:        fto_q <= reg_wdata;
        NVU_REG_NCO_INIT:   nco_init_q <= reg_wdata[NVU_NCO_W-1:0];
        NVU_REG_AGC_CFG: begin
          agc_en_q   <= reg_wdata[NVU_AGC_EN];
          agc_init_q <= reg_wdata[NVU_AGC_INIT_LSB+:NVU_GAIN_W];
          agc_high_q <= reg_wdata[NVU_AGC_HIGH_LSB+:NVU_AGC_LEVEL_W];
          agc_low_q  <= reg_wdata[NVU_AGC_LOW_LSB+:NVU_AGC_LEVEL_W];
        end
        NVU_REG_DC_CFG:     dc_shift_q <= reg_wdata[NVU_DC_SHIFT_LSB+:NVU_DC_SHIFT_W];
        NVU_REG_ACQ_CFG: begin
          acq_m_q    <= reg_wdata[NVU_ACQ_M_LSB+:NVU_M_W];
          acq_cfar_q <= reg_wdata[NVU_ACQ_CFAR_LSB+:NVU_ACQ_CFAR_W];
        end
        NVU_REG_CIR_CFG: begin
          cir_peak_q  <= reg_wdata[NVU_CIR_PEAK_LSB+:NVU_TAP_W];
          cir_shift_q <= reg_wdata[NVU_CIR_SHIFT_LSB+:NVU_CIR_SHIFT_W];
        end
        NVU_REG_FP_CFG: begin
          fp_noise_q <= reg_wdata[NVU_FP_NOISE_LSB+:NVU_FP_FIELD_W];
          fp_peak_q  <= reg_wdata[NVU_FP_PEAK_LSB+:NVU_FP_FIELD_W];
        end
        NVU_REG_STS_CFG: begin
          sts_offset_q <= reg_wdata[NVU_STS_OFFSET_LSB+:NVU_STS_OFFSET_W];
          sts_margin_q <= reg_wdata[NVU_STS_MARGIN_LSB+:NVU_STS_MARGIN_W];
          sts_pnr_q    <= reg_wdata[NVU_STS_PNR_LSB+:NVU_STS_PNR_W];
        end
        NVU_REG_STS_FRAME:  sts_frame_q <= reg_wdata;
        NVU_REG_TX_LEN:     tx_len_q <= reg_wdata[NVU_TX_LEN_W-1:0];
        NVU_REG_CFO_CFG:    cfo_q <= reg_wdata[CFO_CFG_W-1:0];
        NVU_REG_SFD_CFG:    sfd_q <= reg_wdata[SFD_CFG_W-1:0];
        NVU_REG_DET_CFG:    det_q <= reg_wdata[DET_CFG_W-1:0];
        default:            ;
      endcase
    end
  end

  // ==========================================================================
  // Committed and active sets
  // ==========================================================================
  // A re-arm load in the same cycle as a commit copies the committed set as it stood before it.
  reg [CFG_W-1:0] committed_q;
  reg [CFG_W-1:0] active_q;
  wire [DX_W-1:0] active_dx_time;
  wire [CFO_CFG_W-1:0] active_cfo;
  wire [SFD_CFG_W-1:0] active_sfd;
  wire [DET_CFG_W-1:0] active_det;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      committed_q <= CFG_RESET;
      dirty       <= 1'b0;
    end else begin
      if (commit) begin
        committed_q <= shadow_set;
      end

      if (commit) begin
        dirty <= 1'b0;
      end else if (shadow_wr) begin
        dirty <= 1'b1;
      end
    end
  end

  assign {cfg_chain, cfg_rearm, cfg_payload, cfg_rate, cfg_sts_segs, cfg_sfd_len, cfg_code_len,
          cfg_prf, cfg_psr, active_dx_time, cfg_rx_ant_dly, cfg_tx_ant_dly, cfg_pto, cfg_sfdto,
          cfg_fto, cfg_nco_init, cfg_agc_en, cfg_agc_init, cfg_agc_high, cfg_agc_low, cfg_dc_shift,
          cfg_acq_m, cfg_acq_cfar, cfg_cir_peak, cfg_cir_shift, cfg_fp_noise, cfg_fp_peak,
          cfg_sts_offset, cfg_sts_margin, cfg_sts_pnr, cfg_sts_frame, cfg_tx_len, active_cfo,
          active_sfd, active_det} = active_q;

  assign cfg_dx_time = {active_dx_time, {NVU_SUB_W{1'b0}}};
  assign cfg_cfo = {{(NVU_APB_DW - CFO_CFG_W) {1'b0}}, active_cfo};
  // SFD_CFG fills the whole word
  assign cfg_sfd = active_sfd;
  assign cfg_det = {{(NVU_APB_DW - DET_CFG_W) {1'b0}}, active_det};

  // ==========================================================================
  // Commands
  // ==========================================================================
  // BUSY is taken in the setup phase of the CTRL write. ABORT drops the starts of its own write.
  wire abort = ctrl_wr & reg_wdata[NVU_CTRL_ABORT];
  wire start_req = ctrl_wr & ~reg_wdata[NVU_CTRL_ABORT] &
      (reg_wdata[NVU_CTRL_TX_START] | reg_wdata[NVU_CTRL_RX_START]);
  wire start = start_req & ~acc_blocked;

  assign cmd_refused = start_req & acc_blocked;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_cmd_tx      <= 1'b0;
      host_cmd_rx      <= 1'b0;
      host_cmd_delayed <= 1'b0;
      host_cmd_abort   <= 1'b0;
    end else begin
      host_cmd_tx      <= start & reg_wdata[NVU_CTRL_TX_START];
      host_cmd_rx      <= start & reg_wdata[NVU_CTRL_RX_START];
      host_cmd_delayed <= start & reg_wdata[NVU_CTRL_DELAYED];
      host_cmd_abort   <= abort;
    end
  end

  // Active set, loaded by an accepted start so that it holds from the command pulse on, and by
  // a re-arm. A commit in the same write as the start is applied first.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= CFG_RESET;
    end else if (start) begin
      active_q <= commit ? shadow_set : committed_q;
    end else if (seq_cfg_load) begin
      active_q <= committed_q;
    end
  end

  // ==========================================================================
  // Idle-only tables
  // ==========================================================================
  reg [NVU_CODE_W-1:0] code_q;
  reg [NVU_SFD_TBL_W-1:0] sfd_tbl_q;
  reg [127:0] key_q;
  reg [127:0] iv_q;

  wire key_sel = reg_wr_addr[NVU_APB_AW-1:4] == NVU_REG_STS_KEY0[NVU_APB_AW-1:4];
  wire iv_sel = reg_wr_addr[NVU_APB_AW-1:4] == NVU_REG_STS_IV0[NVU_APB_AW-1:4];
  wire code_sel = reg_wr_addr[NVU_APB_AW-1:5] == NVU_REG_CODE0[NVU_APB_AW-1:5];
  wire sfd_sel = reg_wr_addr == NVU_REG_SFD_TABLE;
  wire key_wr = reg_wr & (key_sel | iv_sel);
  wire table_wr = reg_wr & (code_sel | sfd_sel);
  wire [1:0] key_word = reg_wr_addr[3:2];
  wire [2:0] code_word = reg_wr_addr[4:2];

  assign key_refused   = key_wr & acc_blocked;
  assign table_refused = table_wr & acc_blocked;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_q    <= {NVU_CODE_W{1'b0}};
      sfd_tbl_q <= {NVU_SFD_TBL_W{1'b0}};
      key_q     <= 128'd0;
      iv_q      <= 128'd0;
    end else if (!acc_blocked) begin
      if (key_wr & key_sel) begin
        key_q[key_word*NVU_APB_DW+:NVU_APB_DW] <= reg_wdata;
      end

      if (key_wr & iv_sel) begin
        iv_q[key_word*NVU_APB_DW+:NVU_APB_DW] <= reg_wdata;
      end

      if (table_wr & code_sel) begin
        code_q[code_word*NVU_APB_DW+:NVU_APB_DW] <= reg_wdata;
      end

      if (table_wr & sfd_sel) begin
        sfd_tbl_q <= reg_wdata[NVU_SFD_TBL_W-1:0];
      end
    end
  end

  assign host_code    = code_q;
  assign host_sfd_tbl = sfd_tbl_q;
  assign host_sts_key = key_q;
  assign host_sts_iv  = iv_q;

  // ==========================================================================
  // Read back
  // ==========================================================================
  wire [2:0] rd_code_word = rd_addr[4:2];

  always @(*) begin
    rd_data = {NVU_APB_DW{1'b0}};
    case (rd_addr)
      NVU_REG_MODE:       rd_data[NVU_MODE_W-1:0] = mode_q;
      NVU_REG_PSR:        rd_data[NVU_PSR_W-1:0] = psr_q;
      NVU_REG_DX_TIME_LO: rd_data[NVU_APB_DW-1:NVU_SUB_W] = dx_lo_q;
      NVU_REG_DX_TIME_HI: rd_data[DX_HI_W-1:0] = dx_hi_q;
      NVU_REG_ANT_DLY:    rd_data = ant_dly_q;
      NVU_REG_PTO:        rd_data = pto_q;
      NVU_REG_SFDTO:      rd_data = sfdto_q;
      NVU_REG_FTO:        rd_data = fto_q;
      NVU_REG_NCO_INIT:   rd_data[NVU_NCO_W-1:0] = nco_init_q;
      NVU_REG_AGC_CFG: begin
        rd_data[NVU_AGC_EN]                        = agc_en_q;
        rd_data[NVU_AGC_INIT_LSB+:NVU_GAIN_W]      = agc_init_q;
        rd_data[NVU_AGC_HIGH_LSB+:NVU_AGC_LEVEL_W] = agc_high_q;
        rd_data[NVU_AGC_LOW_LSB+:NVU_AGC_LEVEL_W]  = agc_low_q;
      end
      NVU_REG_DC_CFG:     rd_data[NVU_DC_SHIFT_LSB+:NVU_DC_SHIFT_W] = dc_shift_q;
      NVU_REG_ACQ_CFG: begin
        rd_data[NVU_ACQ_M_LSB+:NVU_M_W]           = acq_m_q;
        rd_data[NVU_ACQ_CFAR_LSB+:NVU_ACQ_CFAR_W] = acq_cfar_q;
      end
      NVU_REG_CIR_CFG: begin
        rd_data[NVU_CIR_PEAK_LSB+:NVU_TAP_W]        = cir_peak_q;
        rd_data[NVU_CIR_SHIFT_LSB+:NVU_CIR_SHIFT_W] = cir_shift_q;
      end
      NVU_REG_FP_CFG: begin
        rd_data[NVU_FP_NOISE_LSB+:NVU_FP_FIELD_W] = fp_noise_q;
        rd_data[NVU_FP_PEAK_LSB+:NVU_FP_FIELD_W]  = fp_peak_q;
      end
      NVU_REG_STS_CFG: begin
        rd_data[NVU_STS_OFFSET_LSB+:NVU_STS_OFFSET_W] = sts_offset_q;
        rd_data[NVU_STS_MARGIN_LSB+:NVU_STS_MARGIN_W] = sts_margin_q;
        rd_data[NVU_STS_PNR_LSB+:NVU_STS_PNR_W]       = sts_pnr_q;
      end
      NVU_REG_STS_FRAME:  rd_data = sts_frame_q;
      NVU_REG_TX_LEN:     rd_data[NVU_TX_LEN_W-1:0] = tx_len_q;
      NVU_REG_CFO_CFG:    rd_data[CFO_CFG_W-1:0] = cfo_q;
      NVU_REG_SFD_CFG:    rd_data[SFD_CFG_W-1:0] = sfd_q;
      NVU_REG_DET_CFG:    rd_data[DET_CFG_W-1:0] = det_q;
      NVU_REG_SFD_TABLE:  rd_data[NVU_SFD_TBL_W-1:0] = sfd_tbl_q;
      default: begin
        if (rd_addr[NVU_APB_AW-1:5] == NVU_REG_CODE0[NVU_APB_AW-1:5]) begin
          rd_data = code_q[rd_code_word*NVU_APB_DW+:NVU_APB_DW];
        end
      end
    endcase
  end

endmodule
