// ============================================================================
// nvu_dem.v : PHR and payload receiver
// ============================================================================
module nvu_dem (
    clk,
    rst_n,
    seq_phase,
    seq_abort,
    seq_rx_start,
    cfg_prf,
    cfg_chain,
    cfg_payload,
    cfg_sts_segs,
    host_code,
    rfe_dly_i,
    rfe_dly_q,
    rfe_dly_valid,
    rfe_dly_cyc,
    rfe_dly_slip,
    rfe_dly_slip_dir,
    rfe_dly_slip_lane,
    sfd_commit,
    sfd_confirm,
    sfd_cancel,
    sfd_rmarker,
    sfd_rmarker_skip,
    cfo_res_live,
    cfo_res_tpl,
    cfo_res_valid,
    dem_tpl_addr,
    sfd_tpl_data,
    dem_phr_valid,
    dem_phr_err,
    dem_done,
    dem_pay_err,
    dem_rx_len,
    dem_rx_rate,
    dem_rs_fixed,
    dem_buf_we,
    dem_buf_addr,
    dem_buf_wdata,
    dem_phase_valid,
    dem_phase_err
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_sfd_defs.vh"
  `include "nvu_dem_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Rake fingers, fewer only for reduced-size layout
  parameter integer FINGERS = NVU_DEM_FINGERS;

  localparam integer F = FINGERS;
  localparam integer ChainSmpW = NVU_LANES * NVU_SMP_W;
  localparam integer ResW = NVU_DEM_RES_W;
  localparam integer SlipsW = NVU_DEM_SLIPS_W;
  localparam integer WordW = 2 * ChainSmpW + 3 + NVU_LANE_W + ResW + SlipsW;
  localparam integer SeedW = 14;

  input wire clk;
  input wire rst_n;
  input wire [NVU_PHASE_W-1:0] seq_phase;
  input wire seq_abort;
  input wire seq_rx_start;
  input wire cfg_prf;
  input wire cfg_chain;
  input wire cfg_payload;
  input wire [NVU_STSSEG_W-1:0] cfg_sts_segs;
  // The scrambler seed takes the first 14 code elements
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [NVU_CODE_W-1:0] host_code;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [NVU_CHAINS*ChainSmpW-1:0] rfe_dly_i;
  input wire [NVU_CHAINS*ChainSmpW-1:0] rfe_dly_q;
  input wire [NVU_CHAINS-1:0] rfe_dly_valid;
  input wire [NVU_CHAINS*NVU_CYC_W-1:0] rfe_dly_cyc;
  input wire [NVU_CHAINS-1:0] rfe_dly_slip;
  input wire [NVU_CHAINS-1:0] rfe_dly_slip_dir;
  input wire [NVU_CHAINS*NVU_LANE_W-1:0] rfe_dly_slip_lane;
  input wire sfd_commit;
  input wire sfd_confirm;
  input wire sfd_cancel;
  // The RMARKER is a whole sample
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [NVU_TIME_W-1:0] sfd_rmarker;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire sfd_rmarker_skip;
  input wire [ResW-1:0] cfo_res_live;
  input wire [ResW-1:0] cfo_res_tpl;
  input wire cfo_res_valid;
  output wire [NVU_SFD_TAP_AW-1:0] dem_tpl_addr;
  input wire [2*NVU_CIR_W-1:0] sfd_tpl_data;
  output reg dem_phr_valid;
  output reg dem_phr_err;
  output reg dem_done;
  output reg dem_pay_err;
  output reg [NVU_DEM_LEN_W-1:0] dem_rx_len;
  output reg dem_rx_rate;
  output reg [NVU_DEM_RS_DCNT_W-1:0] dem_rs_fixed;
  output wire dem_buf_we;
  output wire [NVU_BUF_AW-1:0] dem_buf_addr;
  output wire [NVU_APB_DW-1:0] dem_buf_wdata;
  output wire dem_phase_valid;
  output wire [NVU_DEM_PHASE_W-1:0] dem_phase_err;

  // ==========================================================================
  // Frame control
  // ==========================================================================
  reg [NVU_DEM_ST_W-1:0] state_q;
  reg fingers_q;
  reg confirmed_q;
  reg [NVU_SMPT_W-1:0] rmarker_q;
  reg rmarker_skip_q;
  reg [NVU_DEM_BUF_AW-1:0] lag_q;

  wire finger_done;
  wire frame_phr_done;
  wire frame_phr_ok;
  wire [NVU_DEM_LEN_W-1:0] frame_len;
  wire frame_rate;
  wire frame_pay_ready;
  wire [NVU_DEM_SYMCNT_W-1:0] frame_pay_syms;
  wire frame_pay_done;
  wire frame_pay_err;
  wire [NVU_DEM_RS_DCNT_W-1:0] frame_rs_fixed;
  // Read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire sched_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  wire rx_phase = (seq_phase == NVU_PH_RX_TRACK) || (seq_phase == NVU_PH_RX_SFD) ||
      (seq_phase == NVU_PH_RX_STS) || (seq_phase == NVU_PH_RX_PHR) ||
      (seq_phase == NVU_PH_RX_DATA) || (seq_phase == NVU_PH_RX_END);
  wire active = (state_q != NVU_DEM_ST_IDLE);
  wire scan = (state_q == NVU_DEM_ST_SCAN);
  wire flush = active & (seq_abort | seq_rx_start | sfd_cancel | ~rx_phase |
      (frame_phr_done & ~frame_phr_ok) | frame_pay_done);
  wire go = ~active & sfd_commit & cfg_payload & rx_phase & ~seq_abort;
  wire start_phr = scan & ~flush & (fingers_q | finger_done) & (confirmed_q | sfd_confirm);
  wire start_pay = (state_q == NVU_DEM_ST_DECODE) & ~flush & frame_pay_ready;

  // A slip between commit and confirm can still move the RMARKER, and start_phr can fire in the
  // confirm cycle itself, so that cycle takes sfd_rmarker and its skip bit directly.
  wire [NVU_SMPT_W-1:0] rmarker = sfd_confirm ? sfd_rmarker[NVU_TIME_W-1:NVU_SUB_W] : rmarker_q;
  wire rmarker_skip = sfd_confirm ? sfd_rmarker_skip : rmarker_skip_q;

  // Slip boundary, slips up to it are already in sfd_rmarker
  wire [NVU_SMPT_W-1:0] slip_bound = rmarker + {{(NVU_SMPT_W - 1) {1'b0}}, rmarker_skip};

  // STS length in samples, G segments and the final gap
  reg [NVU_SMPT_W-1:0] sts_span;
  always @(*) begin
    case (cfg_sts_segs)
      NVU_STS_ONE:  sts_span = 1 * NVU_DEM_STS_SEG + NVU_STS_GAP;
      NVU_STS_TWO:  sts_span = 2 * NVU_DEM_STS_SEG + NVU_STS_GAP;
      NVU_STS_FOUR: sts_span = 4 * NVU_DEM_STS_SEG + NVU_STS_GAP;
      default:      sts_span = {NVU_SMPT_W{1'b0}};
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= NVU_DEM_ST_IDLE;
      fingers_q      <= 1'b0;
      confirmed_q    <= 1'b0;
      rmarker_q      <= {NVU_SMPT_W{1'b0}};
      rmarker_skip_q <= 1'b0;
      lag_q          <= NVU_DEM_LAG_PHR[NVU_DEM_BUF_AW-1:0];
    end else if (flush) begin
      state_q     <= NVU_DEM_ST_IDLE;
      fingers_q   <= 1'b0;
      confirmed_q <= 1'b0;
      lag_q       <= NVU_DEM_LAG_PHR[NVU_DEM_BUF_AW-1:0];
    end else begin
      // Only the frame's own scan and confirm count. A frame without payload is confirmed while
      // the unit is idle, and that confirm must not start the PHR of the next frame.
      if (finger_done & scan) fingers_q <= 1'b1;
      if (sfd_confirm & scan) begin
        confirmed_q    <= 1'b1;
        rmarker_q      <= sfd_rmarker[NVU_TIME_W-1:NVU_SUB_W];
        rmarker_skip_q <= sfd_rmarker_skip;
      end

      case (state_q)
        NVU_DEM_ST_IDLE: begin
          if (go) state_q <= NVU_DEM_ST_SCAN;
        end
        NVU_DEM_ST_SCAN: begin
          if (start_phr) state_q <= NVU_DEM_ST_PHR;
        end
        NVU_DEM_ST_PHR: begin
          if (frame_phr_done) state_q <= NVU_DEM_ST_DECODE;
        end
        NVU_DEM_ST_DECODE: begin
          if (start_pay) begin
            state_q <= NVU_DEM_ST_PAY;
            lag_q   <= NVU_DEM_LAG_PAY[NVU_DEM_BUF_AW-1:0];
          end
        end
        default: state_q <= state_q;
      endcase
    end
  end

  // Results, held from the PHR verdict to the next operation start
  // The host takes its statistics four cycles after the frame end, and a re-arm can start two
  // cycles after it, so the results are cleared three cycles after seq_rx_start.
  reg [2:0] rx_start_dly_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rx_start_dly_q <= 3'b000;
    else rx_start_dly_q <= {rx_start_dly_q[1:0], seq_rx_start};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dem_phr_valid <= 1'b0;
      dem_phr_err   <= 1'b0;
      dem_done      <= 1'b0;
      dem_pay_err   <= 1'b0;
      dem_rx_len    <= {NVU_DEM_LEN_W{1'b0}};
      dem_rx_rate   <= 1'b0;
      dem_rs_fixed  <= {NVU_DEM_RS_DCNT_W{1'b0}};
    end else if (seq_abort | rx_start_dly_q[2]) begin
      dem_phr_valid <= 1'b0;
      dem_phr_err   <= 1'b0;
      dem_done      <= 1'b0;
      dem_pay_err   <= 1'b0;
      dem_rx_len    <= {NVU_DEM_LEN_W{1'b0}};
      dem_rx_rate   <= 1'b0;
      dem_rs_fixed  <= {NVU_DEM_RS_DCNT_W{1'b0}};
    end else if (active & rx_phase & ~sfd_cancel) begin
      if (frame_phr_done) begin
        dem_phr_valid <= frame_phr_ok;
        dem_phr_err   <= ~frame_phr_ok;
        dem_rx_len    <= frame_len;
        dem_rx_rate   <= frame_rate;
      end
      // Take the RS count with frame_pay_done, because the flush it raises clears the frame's own
      // count in the next cycle.
      if (frame_pay_done) begin
        dem_done     <= 1'b1;
        dem_pay_err  <= frame_pay_err;
        dem_rs_fixed <= frame_rs_fixed;
      end
    end
  end

  // ==========================================================================
  // Replay buffer
  // ==========================================================================
  // The payload is demodulated from a copy that runs NVU_DEM_LAG_PAY cycles behind the
  // delayed stream, because its rate is known only once the PHR has been decoded. The PHR
  // runs NVU_DEM_LAG_PHR cycles behind, which covers the finger scan after sfd_commit.
  wire [ChainSmpW-1:0] in_i = rfe_dly_i[cfg_chain*ChainSmpW+:ChainSmpW];
  wire [ChainSmpW-1:0] in_q = rfe_dly_q[cfg_chain*ChainSmpW+:ChainSmpW];
  wire [NVU_CYC_W-1:0] in_cyc = rfe_dly_cyc[cfg_chain*NVU_CYC_W+:NVU_CYC_W];
  wire [NVU_LANE_W-1:0] in_lane = rfe_dly_slip_lane[cfg_chain*NVU_LANE_W+:NVU_LANE_W];

  // Slip count of the stream, the word's own slip included
  reg [SlipsW-1:0] wr_count_q;
  wire [SlipsW-1:0] wr_slips = !rfe_dly_slip[cfg_chain] ? wr_count_q :
      (rfe_dly_slip_dir[cfg_chain] == NVU_SLIP_SKIP) ? wr_count_q - 1'b1 : wr_count_q + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) wr_count_q <= {SlipsW{1'b0}};
    else if (go) wr_count_q <= {SlipsW{1'b0}};
    else if (active) wr_count_q <= wr_slips;
  end

  wire [WordW-1:0] wr_word = {
    wr_slips,
    cfo_res_live,
    in_lane,
    rfe_dly_slip_dir[cfg_chain],
    rfe_dly_slip[cfg_chain],
    rfe_dly_valid[cfg_chain],
    in_q,
    in_i
  };
  wire [WordW-1:0] rd_word;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WordW-1:0] unused_rdata;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [NVU_DEM_BUF_AW-1:0] wr_addr_q;
  reg [NVU_CYC_W-1:0] rd_cyc_q;
  reg rd_live_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_addr_q <= {NVU_DEM_BUF_AW{1'b0}};
      rd_cyc_q  <= {NVU_CYC_W{1'b0}};
      rd_live_q <= 1'b0;
    end else begin
      wr_addr_q <= wr_addr_q + 1'b1;
      rd_cyc_q  <= in_cyc - {{(NVU_CYC_W - NVU_DEM_BUF_AW) {1'b0}}, lag_q};
      rd_live_q <= active;
    end
  end

  nvu_ram_2p #(
      .DEPTH(NVU_DEM_BUF_DEPTH),
      .WIDTH(WordW),
      .AW   (NVU_DEM_BUF_AW)
  ) u_replay (
      .clk    (clk),
      .a_en   (active),
      .a_we   (1'b1),
      .a_addr (wr_addr_q),
      .a_wdata(wr_word),
      .a_rdata(unused_rdata),
      .b_en   (active),
      .b_we   (1'b0),
      .b_addr (wr_addr_q - lag_q),
      .b_wdata({WordW{1'b0}}),
      .b_rdata(rd_word)
  );

  // The buffer is written only while a frame runs, so words from before the start are
  // never read as valid: the schedule lies after the RMARKER.
  wire str_valid = rd_live_q & rd_word[2*ChainSmpW];
  wire str_slip = rd_live_q & rd_word[2*ChainSmpW+1];
  wire str_slip_dir = rd_word[2*ChainSmpW+2];
  wire [NVU_LANE_W-1:0] str_slip_lane = rd_word[2*ChainSmpW+3+:NVU_LANE_W];
  wire [ChainSmpW-1:0] str_i = rd_word[0+:ChainSmpW];
  wire [ChainSmpW-1:0] str_q = rd_word[ChainSmpW+:ChainSmpW];
  wire [ResW-1:0] str_res = rd_word[2*ChainSmpW+3+NVU_LANE_W+:ResW];
  wire [SlipsW-1:0] str_slips = rd_word[2*ChainSmpW+3+NVU_LANE_W+ResW+:SlipsW];

  // ==========================================================================
  // Fingers, schedule, rake and metrics
  // ==========================================================================
  wire [F*NVU_SFD_TAP_AW-1:0] finger_tap;
  wire [F*NVU_DEM_WGT_W-1:0] finger_wi;
  wire [F*NVU_DEM_WGT_W-1:0] finger_wq;
  // Observation points of the trace and the unit bench
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NVU_DEM_SHIFT_W-1:0] finger_shift;
  wire renew_busy;
  wire renew_start;
  wire [NVU_DEM_DISP_W-1:0] renew_disp;
  wire renew_commit;
  /* verilator lint_on UNUSEDSIGNAL */
  wire set_valid;
  wire [SlipsW-1:0] set_slips;
  wire [NVU_DEM_SETS*F*NVU_DEM_WGT_W-1:0] set_wi;
  wire [NVU_DEM_SETS*F*NVU_DEM_WGT_W-1:0] set_wq;
  wire demodulating = (state_q == NVU_DEM_ST_PHR) || (state_q == NVU_DEM_ST_DECODE) ||
      (state_q == NVU_DEM_ST_PAY);

  nvu_dem_finger #(
      .FINGERS(F)
  ) u_finger (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .start       (go),
      .dem_tpl_addr(dem_tpl_addr),
      .sfd_tpl_data(sfd_tpl_data),
      .done        (finger_done),
      .finger_tap  (finger_tap),
      .finger_wi   (finger_wi),
      .finger_wq   (finger_wq),
      .finger_shift(finger_shift),
      .enable      (demodulating & cfo_res_valid & ~flush),
      .word_valid  (str_valid),
      .word_res    (str_res),
      .word_slips  (str_slips),
      .cfo_res_tpl (cfo_res_tpl),
      .renew_busy  (renew_busy),
      .renew_start (renew_start),
      .renew_disp  (renew_disp),
      .renew_commit(renew_commit),
      .set_valid   (set_valid),
      .set_slips   (set_slips),
      .set_wi      (set_wi),
      .set_wq      (set_wq)
  );

  wire [NVU_LANES-1:0] lane_act;
  wire [NVU_LANES-1:0] lane_neg;
  wire [NVU_LANES-1:0] lane_bin;
  wire [          1:0] bin_start;
  wire [          1:0] bin_end;
  wire                 sched_last;
  // Read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire                 sched_late;
  /* verilator lint_on UNUSEDSIGNAL */

  nvu_dem_sched u_sched (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .start_phr    (start_phr),
      .start_pay    (start_pay),
      .phr_time     (rmarker + sts_span),
      .slip_from    (slip_bound),
      .pay_syms     (frame_pay_syms),
      .pay_rate     (frame_rate),
      .cfg_prf      (cfg_prf),
      .host_code    (host_code[0+:2*SeedW]),
      .str_cyc      (rd_cyc_q),
      .str_slip     (str_slip),
      .str_slip_dir (str_slip_dir),
      .str_slip_lane(str_slip_lane),
      .lane_act     (lane_act),
      .lane_neg     (lane_neg),
      .lane_bin     (lane_bin),
      .bin_start    (bin_start),
      .bin_end      (bin_end),
      .sym_last     (sched_last),
      .busy         (sched_busy),
      .late         (sched_late)
  );

  wire                          sym_valid;
  wire                          sym_end;
  wire signed [NVU_DEM_Y_W-1:0] y0_re;
  wire signed [NVU_DEM_Y_W-1:0] y0_im;
  wire signed [NVU_DEM_Y_W-1:0] y1_re;
  wire signed [NVU_DEM_Y_W-1:0] y1_im;

  nvu_dem_rake #(
      .FINGERS(F)
  ) u_rake (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .str_valid (str_valid),
      .str_i     (str_i),
      .str_q     (str_q),
      .str_slips (str_slips),
      .finger_tap(finger_tap),
      .finger_wi (finger_wi),
      .finger_wq (finger_wq),
      .set_valid (set_valid),
      .set_slips (set_slips),
      .set_wi    (set_wi),
      .set_wq    (set_wq),
      .lane_act  (lane_act),
      .lane_neg  (lane_neg),
      .lane_bin  (lane_bin),
      .bin_start (bin_start),
      .bin_end   (bin_end),
      .sym_last  (sched_last),
      .sym_valid (sym_valid),
      .sym_end   (sym_end),
      .y0_re     (y0_re),
      .y0_im     (y0_im),
      .y1_re     (y1_re),
      .y1_im     (y1_im)
  );

  wire                             vit_in_valid;
  wire                             vit_in_first;
  wire                             vit_in_last;
  wire        [NVU_DEM_SOFT_W-1:0] vit_in_pos;
  wire        [NVU_DEM_SOFT_W-1:0] vit_in_pol;
  wire                             ph_valid;
  wire signed [     NVU_DEM_Y_W:0] ph_re;
  wire signed [     NVU_DEM_Y_W:0] ph_im;

  nvu_dem_soft u_soft (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .block_start (start_phr | start_pay),
      .block_phr   (start_phr),
      .block_fast  (start_pay & frame_rate),
      .sym_valid   (sym_valid),
      .sym_end     (sym_end),
      .y0_re       (y0_re),
      .y0_im       (y0_im),
      .y1_re       (y1_re),
      .y1_im       (y1_im),
      .vit_in_valid(vit_in_valid),
      .vit_in_first(vit_in_first),
      .vit_in_last (vit_in_last),
      .vit_in_pos  (vit_in_pos),
      .vit_in_pol  (vit_in_pol),
      .ph_valid    (ph_valid),
      .ph_re       (ph_re),
      .ph_im       (ph_im)
  );

  nvu_dem_phase u_phase (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .block_start    (start_phr | start_pay),
      .block_fast     (start_pay & frame_rate),
      .ph_valid       (ph_valid),
      .ph_re          (ph_re),
      .ph_im          (ph_im),
      .dem_phase_valid(dem_phase_valid),
      .dem_phase_err  (dem_phase_err)
  );

  // ==========================================================================
  // Decoders and framing
  // ==========================================================================
  wire                        vit_out_valid;
  wire                        vit_out_bit;
  wire                        vit_out_last;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                        vit_busy;
  wire                        rs_busy;
  wire [   NVU_DEM_CRC_W-1:0] crc_value;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                        crc_init;
  wire                        crc_valid;
  wire [                 7:0] crc_octet;
  wire                        crc_zero;
  wire                        rs_in_valid;
  wire                        rs_in_first;
  wire [                 5:0] rs_in_k;
  wire [NVU_DEM_RS_SYM_W-1:0] rs_in_sym;
  wire                        rs_out_valid;
  wire [NVU_DEM_RS_SYM_W-1:0] rs_out_sym;
  wire                        rs_out_last;
  wire                        rs_out_fail;
  wire [NVU_DEM_RS_ERR_W-1:0] rs_out_nerr;

  nvu_dem_vit u_vit (
      .clk          (clk),
      .rst_n        (rst_n),
      .dem_clear    (flush),
      .vit_in_valid (vit_in_valid),
      .vit_in_first (vit_in_first),
      .vit_in_last  (vit_in_last),
      .vit_in_pos   (vit_in_pos),
      .vit_in_pol   (vit_in_pol),
      .vit_out_valid(vit_out_valid),
      .vit_out_bit  (vit_out_bit),
      .vit_out_last (vit_out_last),
      .vit_busy     (vit_busy)
  );

  nvu_dem_rs u_rs (
      .clk         (clk),
      .rst_n       (rst_n),
      .dem_clear   (flush),
      .rs_in_valid (rs_in_valid),
      .rs_in_first (rs_in_first),
      .rs_in_k     (rs_in_k),
      .rs_in_sym   (rs_in_sym),
      .rs_out_valid(rs_out_valid),
      .rs_out_sym  (rs_out_sym),
      .rs_out_last (rs_out_last),
      .rs_out_fail (rs_out_fail),
      .rs_out_nerr (rs_out_nerr),
      .rs_busy     (rs_busy)
  );

  nvu_dem_crc u_crc (
      .clk      (clk),
      .rst_n    (rst_n),
      .dem_clear(flush),
      .crc_init (crc_init),
      .crc_valid(crc_valid),
      .crc_octet(crc_octet),
      .crc_value(crc_value),
      .crc_zero (crc_zero)
  );

  nvu_dem_frame u_frame (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .start        (start_phr),
      .vit_out_valid(vit_out_valid),
      .vit_out_bit  (vit_out_bit),
      .vit_out_last (vit_out_last),
      .crc_init     (crc_init),
      .crc_valid    (crc_valid),
      .crc_octet    (crc_octet),
      .crc_zero     (crc_zero),
      .rs_in_valid  (rs_in_valid),
      .rs_in_first  (rs_in_first),
      .rs_in_k      (rs_in_k),
      .rs_in_sym    (rs_in_sym),
      .rs_out_valid (rs_out_valid),
      .rs_out_sym   (rs_out_sym),
      .rs_out_last  (rs_out_last),
      .rs_out_fail  (rs_out_fail),
      .rs_out_nerr  (rs_out_nerr),
      .phr_done     (frame_phr_done),
      .phr_ok       (frame_phr_ok),
      .phr_len      (frame_len),
      .phr_rate     (frame_rate),
      .pay_ready    (frame_pay_ready),
      .pay_syms     (frame_pay_syms),
      .pay_done     (frame_pay_done),
      .pay_err      (frame_pay_err),
      .rs_fixed     (frame_rs_fixed),
      .dem_buf_we   (dem_buf_we),
      .dem_buf_addr (dem_buf_addr),
      .dem_buf_wdata(dem_buf_wdata)
  );

endmodule
