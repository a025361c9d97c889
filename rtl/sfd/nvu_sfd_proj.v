// ============================================================================
// nvu_sfd_proj.v : SFD template, projection and symbol decision
// ============================================================================
module nvu_sfd_proj (
    clk,
    rst_n,
    proj_clear,
    cfo_coarse_done,
    tpl_frozen,
    thr_end,
    thr_tern,
    chunk_valid,
    chunk_idx,
    chunk_i,
    chunk_q,
    chunk_sym,
    dem_tpl_addr,
    sfd_tpl_data,
    first_evt,
    sfd_proj_valid,
    sfd_proj_i,
    sfd_proj_q,
    sfd_proj_tpl,
    dec_valid,
    dec_sym,
    dec_tpl,
    dec_cnt,
    dec_depart,
    dec_tern,
    soft_pass,
    last_y,
    last_energy,
    dec_y,
    dec_soft,
    soft_total,
    dec_ysum,
    dec_energy,
    tpl_wr_first,
    tpl_wr_count,
    tpl_energy,
    tpl_window_power,
    det_step,
    det_tpl_i,
    det_tpl_q
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_sfd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LANE_BUS_W = NVU_LANES * NVU_CORR_W;
  localparam integer STAGES = 5;
  localparam [NVU_SFD_CNT_W-1:0] TPL_MAX = NVU_SFD_TPL_MAX[NVU_SFD_CNT_W-1:0];
  localparam [NVU_SFD_TAP_AW-1:0] DIFF_LO = NVU_SFD_DIFF_LO[NVU_SFD_TAP_AW-1:0];
  localparam [NVU_SFD_TAP_AW-1:0] DIFF_HI = NVU_SFD_DIFF_HI[NVU_SFD_TAP_AW-1:0];

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;
  input wire proj_clear;
  input wire cfo_coarse_done;
  input wire tpl_frozen;
  input wire [7:0] thr_end;
  input wire [7:0] thr_tern;

  input wire chunk_valid;
  input wire [NVU_SFD_CHUNK_AW-1:0] chunk_idx;
  input wire [LANE_BUS_W-1:0] chunk_i;
  input wire [LANE_BUS_W-1:0] chunk_q;
  input wire [NVU_SFD_IDX_W-1:0] chunk_sym;

  input wire [NVU_SFD_TAP_AW-1:0] dem_tpl_addr;
  output reg [2*NVU_CIR_W-1:0] sfd_tpl_data;

  output reg first_evt;

  output reg sfd_proj_valid;
  output reg [NVU_SFD_PROJ_W-1:0] sfd_proj_i;
  output reg [NVU_SFD_PROJ_W-1:0] sfd_proj_q;
  output reg sfd_proj_tpl;

  output reg dec_valid;
  output reg [NVU_SFD_IDX_W-1:0] dec_sym;
  output reg dec_tpl;
  output reg [NVU_SFD_CNT_W-1:0] dec_cnt;
  output reg dec_depart;
  output reg [NVU_PULSE_W-1:0] dec_tern;

  input wire soft_pass;
  output signed [NVU_SFD_NP_W-1:0] last_y;
  wire signed [NVU_SFD_NP_W-1:0] last_y;
  output wire [NVU_SFD_E_W-1:0] last_energy;
  output reg signed [NVU_SFD_NP_W-1:0] dec_y;
  output reg dec_soft;

  // Confirm guard
  input signed [NVU_SFD_YSUM_W-1:0] soft_total;
  wire signed [NVU_SFD_YSUM_W-1:0] soft_total;
  output reg signed [NVU_SFD_YSUM_W-1:0] dec_ysum;
  output reg [NVU_SFD_E_W-1:0] dec_energy;

  // Detection check
  output wire tpl_wr_first;
  output wire [NVU_SFD_CNT_W-1:0] tpl_wr_count;
  output wire [NVU_SFD_E_W-1:0] tpl_energy;
  output wire [NVU_SFD_Q_W-1:0] tpl_window_power;
  input wire [NVU_SFD_DET_STEP_AW-1:0] det_step;
  output reg [NVU_SFD_TPL_W*NVU_SFD_DET_LANES-1:0] det_tpl_i;
  output reg [NVU_SFD_TPL_W*NVU_SFD_DET_LANES-1:0] det_tpl_q;

  integer k;

  // ==========================================================================
  // Template and window buffer
  // ==========================================================================
  reg signed [NVU_SFD_TPL_W-1:0] tpl_i[0:NVU_SFD_TAPS-1];
  reg signed [NVU_SFD_TPL_W-1:0] tpl_q[0:NVU_SFD_TAPS-1];
  reg signed [NVU_CORR_W-1:0] wbuf_i[0:NVU_SFD_TAPS-1];
  reg signed [NVU_CORR_W-1:0] wbuf_q[0:NVU_SFD_TAPS-1];

  // Template state, valid for the windows decided so far
  reg tpl_on_q;
  reg [NVU_SFD_CNT_W-1:0] cnt_q;
  reg [NVU_SFD_E_W-1:0] energy_q;
  reg [NVU_SFD_Q_W-1:0] window_power_q;
  reg [NVU_SFD_MODE_W-1:0] mode_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < NVU_SFD_TAPS; k = k + 1) begin
        wbuf_i[k] <= {NVU_CORR_W{1'b0}};
        wbuf_q[k] <= {NVU_CORR_W{1'b0}};
      end
    end else if (chunk_valid) begin
      for (k = 0; k < NVU_LANES; k = k + 1) begin
        wbuf_i[{chunk_idx, k[2:0]}] <= chunk_i[k*NVU_CORR_W+:NVU_CORR_W];
        wbuf_q[{chunk_idx, k[2:0]}] <= chunk_q[k*NVU_CORR_W+:NVU_CORR_W];
      end
    end
  end

  // ==========================================================================
  // Stage 2, template chunk read
  // ==========================================================================
  reg v2_q;
  reg [NVU_SFD_CHUNK_AW-1:0] c2_q;
  reg [NVU_SFD_IDX_W-1:0] s2_q;
  reg signed [NVU_CORR_W-1:0] a2_i[0:NVU_LANES-1];
  reg signed [NVU_CORR_W-1:0] a2_q[0:NVU_LANES-1];
  reg signed [NVU_SFD_TPL_W-1:0] t2_i[0:NVU_LANES-1];
  reg signed [NVU_SFD_TPL_W-1:0] t2_q[0:NVU_LANES-1];

  // DIFF tap mask
  // mode_q still holds the mode of the previous window during these reads,
  // because the mode of this window is latched five cycles after its first chunk.
  wire tpl_diff = (mode_q == NVU_SFD_MODE_DIFF);
  reg [NVU_LANES-1:0] tap_keep;
  reg [NVU_SFD_TAP_AW-1:0] tap;

  always @(*) begin
    for (k = 0; k < NVU_LANES; k = k + 1) begin
      tap = {chunk_idx, k[2:0]};
      tap_keep[k] = ~tpl_diff | ((tap >= DIFF_LO) & (tap <= DIFF_HI));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v2_q <= 1'b0;
      c2_q <= {NVU_SFD_CHUNK_AW{1'b0}};
      s2_q <= {NVU_SFD_IDX_W{1'b0}};
      for (k = 0; k < NVU_LANES; k = k + 1) begin
        a2_i[k] <= {NVU_CORR_W{1'b0}};
        a2_q[k] <= {NVU_CORR_W{1'b0}};
        t2_i[k] <= {NVU_SFD_TPL_W{1'b0}};
        t2_q[k] <= {NVU_SFD_TPL_W{1'b0}};
      end
    end else begin
      v2_q <= chunk_valid & ~proj_clear;
      c2_q <= chunk_idx;
      s2_q <= chunk_sym;
      for (k = 0; k < NVU_LANES; k = k + 1) begin
        a2_i[k] <= chunk_i[k*NVU_CORR_W+:NVU_CORR_W];
        a2_q[k] <= chunk_q[k*NVU_CORR_W+:NVU_CORR_W];
        t2_i[k] <= tpl_i[{chunk_idx, k[2:0]}] & {NVU_SFD_TPL_W{tap_keep[k]}};
        t2_q[k] <= tpl_q[{chunk_idx, k[2:0]}] & {NVU_SFD_TPL_W{tap_keep[k]}};
      end
    end
  end

  // ==========================================================================
  // Stage 3, products conj(T) w and window squares
  // ==========================================================================
  reg v3_q;
  reg [NVU_SFD_CHUNK_AW-1:0] c3_q;
  reg [NVU_SFD_IDX_W-1:0] s3_q;
  reg signed [NVU_SFD_PROD_W-1:0] pr_ii[0:NVU_LANES-1];
  reg signed [NVU_SFD_PROD_W-1:0] pr_qq[0:NVU_LANES-1];
  reg signed [NVU_SFD_PROD_W-1:0] pr_iq[0:NVU_LANES-1];
  reg signed [NVU_SFD_PROD_W-1:0] pr_qi[0:NVU_LANES-1];
  reg [NVU_SFD_SQ_W-1:0] sq_i[0:NVU_LANES-1];
  reg [NVU_SFD_SQ_W-1:0] sq_q[0:NVU_LANES-1];
  reg signed [NVU_SFD_SQ_W-1:0] sq_i_full[0:NVU_LANES-1];
  reg signed [NVU_SFD_SQ_W-1:0] sq_q_full[0:NVU_LANES-1];

  always @(*) begin
    for (k = 0; k < NVU_LANES; k = k + 1) begin
      sq_i_full[k] = a2_i[k] * a2_i[k];
      sq_q_full[k] = a2_q[k] * a2_q[k];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v3_q <= 1'b0;
      c3_q <= {NVU_SFD_CHUNK_AW{1'b0}};
      s3_q <= {NVU_SFD_IDX_W{1'b0}};
      for (k = 0; k < NVU_LANES; k = k + 1) begin
        pr_ii[k] <= {NVU_SFD_PROD_W{1'b0}};
        pr_qq[k] <= {NVU_SFD_PROD_W{1'b0}};
        pr_iq[k] <= {NVU_SFD_PROD_W{1'b0}};
        pr_qi[k] <= {NVU_SFD_PROD_W{1'b0}};
        sq_i[k]  <= {NVU_SFD_SQ_W{1'b0}};
        sq_q[k]  <= {NVU_SFD_SQ_W{1'b0}};
      end
    end else begin
      v3_q <= v2_q & ~proj_clear;
      c3_q <= c2_q;
      s3_q <= s2_q;
      for (k = 0; k < NVU_LANES; k = k + 1) begin
        pr_ii[k] <= t2_i[k] * a2_i[k];
        pr_qq[k] <= t2_q[k] * a2_q[k];
        pr_iq[k] <= t2_i[k] * a2_q[k];
        pr_qi[k] <= t2_q[k] * a2_i[k];
        sq_i[k]  <= $unsigned(sq_i_full[k]);
        sq_q[k]  <= $unsigned(sq_q_full[k]);
      end
    end
  end

  // ==========================================================================
  // Stage 4, lane sums
  // ==========================================================================
  reg v4a_q;
  reg [NVU_SFD_CHUNK_AW-1:0] c4a_q;
  reg [NVU_SFD_IDX_W-1:0] s4a_q;
  reg signed [NVU_SFD_PROD_W:0] lane_re[0:NVU_LANES-1];
  reg signed [NVU_SFD_PROD_W:0] lane_im[0:NVU_LANES-1];
  reg [NVU_SFD_SQ_W:0] lane_sq[0:NVU_LANES-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v4a_q <= 1'b0;
      c4a_q <= {NVU_SFD_CHUNK_AW{1'b0}};
      s4a_q <= {NVU_SFD_IDX_W{1'b0}};
      for (k = 0; k < NVU_LANES; k = k + 1) begin
        lane_re[k] <= {(NVU_SFD_PROD_W + 1) {1'b0}};
        lane_im[k] <= {(NVU_SFD_PROD_W + 1) {1'b0}};
        lane_sq[k] <= {(NVU_SFD_SQ_W + 1) {1'b0}};
      end
    end else begin
      v4a_q <= v3_q & ~proj_clear;
      c4a_q <= c3_q;
      s4a_q <= s3_q;
      for (k = 0; k < NVU_LANES; k = k + 1) begin
        lane_re[k] <= {pr_ii[k][NVU_SFD_PROD_W-1], pr_ii[k]} + {pr_qq[k][NVU_SFD_PROD_W-1], pr_qq[k]};
        lane_im[k] <= {pr_iq[k][NVU_SFD_PROD_W-1], pr_iq[k]} - {pr_qi[k][NVU_SFD_PROD_W-1], pr_qi[k]};
        lane_sq[k] <= {1'b0, sq_i[k]} + {1'b0, sq_q[k]};
      end
    end
  end

  // ==========================================================================
  // Stage 5, chunk sums
  // ==========================================================================
  reg v4_q;
  reg [NVU_SFD_CHUNK_AW-1:0] c4_q;
  reg [NVU_SFD_IDX_W-1:0] s4_q;
  reg signed [NVU_SFD_CSUM_W-1:0] csum_re_q;
  reg signed [NVU_SFD_CSUM_W-1:0] csum_im_q;
  reg [NVU_SFD_CSQ_W-1:0] csum_sq_q;
  reg signed [NVU_SFD_CSUM_W-1:0] lane_re_ext[0:NVU_LANES-1];
  reg signed [NVU_SFD_CSUM_W-1:0] lane_im_ext[0:NVU_LANES-1];
  reg [NVU_SFD_CSQ_W-1:0] lane_sq_ext[0:NVU_LANES-1];

  always @(*) begin
    for (k = 0; k < NVU_LANES; k = k + 1) begin
      lane_re_ext[k] = {
        {(NVU_SFD_CSUM_W - NVU_SFD_PROD_W - 1) {lane_re[k][NVU_SFD_PROD_W]}}, lane_re[k]
      };
      lane_im_ext[k] = {
        {(NVU_SFD_CSUM_W - NVU_SFD_PROD_W - 1) {lane_im[k][NVU_SFD_PROD_W]}}, lane_im[k]
      };
      lane_sq_ext[k] = {{(NVU_SFD_CSQ_W - NVU_SFD_SQ_W - 1) {1'b0}}, lane_sq[k]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v4_q      <= 1'b0;
      c4_q      <= {NVU_SFD_CHUNK_AW{1'b0}};
      s4_q      <= {NVU_SFD_IDX_W{1'b0}};
      csum_re_q <= {NVU_SFD_CSUM_W{1'b0}};
      csum_im_q <= {NVU_SFD_CSUM_W{1'b0}};
      csum_sq_q <= {NVU_SFD_CSQ_W{1'b0}};
    end else begin
      v4_q <= v4a_q & ~proj_clear;
      c4_q <= c4a_q;
      s4_q <= s4a_q;
      csum_re_q <= ((lane_re_ext[0] + lane_re_ext[1]) + (lane_re_ext[2] + lane_re_ext[3])) +
                   ((lane_re_ext[4] + lane_re_ext[5]) + (lane_re_ext[6] + lane_re_ext[7]));
      csum_im_q <= ((lane_im_ext[0] + lane_im_ext[1]) + (lane_im_ext[2] + lane_im_ext[3])) +
                   ((lane_im_ext[4] + lane_im_ext[5]) + (lane_im_ext[6] + lane_im_ext[7]));
      csum_sq_q <= ((lane_sq_ext[0] + lane_sq_ext[1]) + (lane_sq_ext[2] + lane_sq_ext[3])) +
                   ((lane_sq_ext[4] + lane_sq_ext[5]) + (lane_sq_ext[6] + lane_sq_ext[7]));
    end
  end

  // ==========================================================================
  // Stage 6, window accumulation
  // ==========================================================================
  reg p_valid_q;
  reg [NVU_SFD_IDX_W-1:0] p_sym_q;
  reg signed [NVU_SFD_P_W-1:0] p_re_q;
  reg signed [NVU_SFD_P_W-1:0] p_im_q;
  reg [NVU_SFD_WSQ_W-1:0] p_sq_q;

  wire signed [NVU_SFD_P_W-1:0] csum_re_ext = {
    {(NVU_SFD_P_W - NVU_SFD_CSUM_W) {csum_re_q[NVU_SFD_CSUM_W-1]}}, csum_re_q
  };
  wire signed [NVU_SFD_P_W-1:0] csum_im_ext = {
    {(NVU_SFD_P_W - NVU_SFD_CSUM_W) {csum_im_q[NVU_SFD_CSUM_W-1]}}, csum_im_q
  };
  wire [NVU_SFD_WSQ_W-1:0] csum_sq_ext = {{(NVU_SFD_WSQ_W - NVU_SFD_CSQ_W) {1'b0}}, csum_sq_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p_valid_q <= 1'b0;
      p_sym_q   <= {NVU_SFD_IDX_W{1'b0}};
      p_re_q    <= {NVU_SFD_P_W{1'b0}};
      p_im_q    <= {NVU_SFD_P_W{1'b0}};
      p_sq_q    <= {NVU_SFD_WSQ_W{1'b0}};
    end else begin
      p_valid_q <= v4_q & (c4_q == 2'd3) & ~proj_clear;
      if (v4_q) begin
        p_sym_q <= s4_q;
        if (c4_q == 2'd0) begin
          p_re_q <= csum_re_ext;
          p_im_q <= csum_im_ext;
          p_sq_q <= csum_sq_ext;
        end else begin
          p_re_q <= p_re_q + csum_re_ext;
          p_im_q <= p_im_q + csum_im_ext;
          p_sq_q <= p_sq_q + csum_sq_ext;
        end
      end
    end
  end

  // ==========================================================================
  // Template update, five cycles behind the chunk read
  // ==========================================================================
  // The update trails the read so that the decision of the previous symbol
  // is known before this window is added, and it still lands before the
  // next window reads the same chunk (windows start at least 7 cycles apart).
  reg [STAGES-1:0] upd_v_q;
  reg [NVU_SFD_CHUNK_AW*STAGES-1:0] upd_c_q;

  wire upd_v = upd_v_q[STAGES-1];
  wire [NVU_SFD_CHUNK_AW-1:0] upd_c = upd_c_q[NVU_SFD_CHUNK_AW*(STAGES-1)+:NVU_SFD_CHUNK_AW];
  wire upd_first = upd_v & (upd_c == 2'd0);

  reg [NVU_SFD_MODE_W-1:0] mode_now;

  always @(*) begin
    if (!tpl_on_q) mode_now = cfo_coarse_done ? NVU_SFD_MODE_FIRST : NVU_SFD_MODE_DIFF;
    else if (tpl_frozen || cnt_q >= TPL_MAX) mode_now = NVU_SFD_MODE_HOLD;
    else mode_now = NVU_SFD_MODE_ADD;
  end

  wire [NVU_SFD_MODE_W-1:0] mode_cur = upd_first ? mode_now : mode_q;

  // Count after the update that starts now, for the detection check
  assign tpl_wr_first = upd_first & ~proj_clear &
                        ((mode_now == NVU_SFD_MODE_FIRST) | (mode_now == NVU_SFD_MODE_ADD));
  assign tpl_wr_count = (mode_now == NVU_SFD_MODE_FIRST) ? {{(NVU_SFD_CNT_W - 1) {1'b0}}, 1'b1} :
                        cnt_q + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_v_q   <= {STAGES{1'b0}};
      upd_c_q   <= {(NVU_SFD_CHUNK_AW * STAGES) {1'b0}};
      mode_q    <= NVU_SFD_MODE_DIFF;
      first_evt <= 1'b0;
    end else begin
      upd_v_q   <= proj_clear ? {STAGES{1'b0}} : {upd_v_q[STAGES-2:0], chunk_valid};
      upd_c_q   <= {upd_c_q[NVU_SFD_CHUNK_AW*(STAGES-1)-1:0], chunk_idx};
      first_evt <= upd_first & (mode_now == NVU_SFD_MODE_FIRST) & ~proj_clear;
      if (upd_first) mode_q <= mode_now;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < NVU_SFD_TAPS; k = k + 1) begin
        tpl_i[k] <= {NVU_SFD_TPL_W{1'b0}};
        tpl_q[k] <= {NVU_SFD_TPL_W{1'b0}};
      end
    end else if (upd_v && mode_cur != NVU_SFD_MODE_HOLD && !proj_clear) begin
      for (k = 0; k < NVU_LANES; k = k + 1) begin
        if (mode_cur == NVU_SFD_MODE_ADD) begin
          tpl_i[{
            upd_c, k[2:0]
          }] <= tpl_i[{upd_c, k[2:0]}] +
              {{(NVU_SFD_TPL_W - NVU_CORR_W) {wbuf_i[{upd_c, k[2:0]}][NVU_CORR_W-1]}},
               wbuf_i[{upd_c, k[2:0]}]};
          tpl_q[{
            upd_c, k[2:0]
          }] <= tpl_q[{upd_c, k[2:0]}] +
              {{(NVU_SFD_TPL_W - NVU_CORR_W) {wbuf_q[{upd_c, k[2:0]}][NVU_CORR_W-1]}},
               wbuf_q[{upd_c, k[2:0]}]};
        end else begin
          tpl_i[{
            upd_c, k[2:0]
          }] <= {
            {(NVU_SFD_TPL_W - NVU_CORR_W) {wbuf_i[{upd_c, k[2:0]}][NVU_CORR_W-1]}},
            wbuf_i[{upd_c, k[2:0]}]
          };
          tpl_q[{
            upd_c, k[2:0]
          }] <= {
            {(NVU_SFD_TPL_W - NVU_CORR_W) {wbuf_q[{upd_c, k[2:0]}][NVU_CORR_W-1]}},
            wbuf_q[{upd_c, k[2:0]}]
          };
        end
      end
    end
  end

  // ==========================================================================
  // Decision stage 1, scaled projection and next energy
  // ==========================================================================
  reg d1_valid_q;
  reg [NVU_SFD_IDX_W-1:0] d1_sym_q;
  reg d1_tpl_q;
  reg [NVU_SFD_CNT_W-1:0] d1_cnt_q;
  reg signed [NVU_SFD_NP_W-1:0] np_q;
  reg signed [NVU_SFD_NP_W-1:0] esum_q;
  reg [NVU_SFD_WSQ_W-1:0] d1_sq_q;

  wire signed [NVU_SFD_CNT_W:0] cnt_s = {1'b0, cnt_q};
  wire signed [NVU_SFD_NP_W-1:0] p_re_ext = {
    {(NVU_SFD_NP_W - NVU_SFD_P_W) {p_re_q[NVU_SFD_P_W-1]}}, p_re_q
  };
  wire signed [NVU_SFD_NP_W-1:0] e_ext = {{(NVU_SFD_NP_W - NVU_SFD_E_W) {1'b0}}, energy_q};
  wire signed [NVU_SFD_NP_W-1:0] sq_ext = {{(NVU_SFD_NP_W - NVU_SFD_WSQ_W) {1'b0}}, p_sq_q};

  // Projection output, floor shift and saturation
  localparam integer SHIFTED_W = NVU_SFD_P_W - NVU_SFD_PROJ_SHIFT;
  wire signed [SHIFTED_W-1:0] re_sh = p_re_q[NVU_SFD_P_W-1:NVU_SFD_PROJ_SHIFT];
  wire signed [SHIFTED_W-1:0] im_sh = p_im_q[NVU_SFD_P_W-1:NVU_SFD_PROJ_SHIFT];
  localparam signed [SHIFTED_W-1:0] OUT_MAX = (1 <<< (NVU_SFD_PROJ_W - 1)) - 1;
  localparam signed [SHIFTED_W-1:0] OUT_MIN = -(1 <<< (NVU_SFD_PROJ_W - 1));
  wire [NVU_SFD_PROJ_W-1:0] re_sat = (re_sh > OUT_MAX) ? OUT_MAX[NVU_SFD_PROJ_W-1:0] :
                                     (re_sh < OUT_MIN) ? OUT_MIN[NVU_SFD_PROJ_W-1:0] :
                                     re_sh[NVU_SFD_PROJ_W-1:0];
  wire [NVU_SFD_PROJ_W-1:0] im_sat = (im_sh > OUT_MAX) ? OUT_MAX[NVU_SFD_PROJ_W-1:0] :
                                     (im_sh < OUT_MIN) ? OUT_MIN[NVU_SFD_PROJ_W-1:0] :
                                     im_sh[NVU_SFD_PROJ_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d1_valid_q     <= 1'b0;
      d1_sym_q       <= {NVU_SFD_IDX_W{1'b0}};
      d1_tpl_q       <= 1'b0;
      d1_cnt_q       <= {NVU_SFD_CNT_W{1'b0}};
      np_q           <= {NVU_SFD_NP_W{1'b0}};
      esum_q         <= {NVU_SFD_NP_W{1'b0}};
      d1_sq_q        <= {NVU_SFD_WSQ_W{1'b0}};
      sfd_proj_valid <= 1'b0;
      sfd_proj_i     <= {NVU_SFD_PROJ_W{1'b0}};
      sfd_proj_q     <= {NVU_SFD_PROJ_W{1'b0}};
      sfd_proj_tpl   <= 1'b0;
    end else begin
      d1_valid_q     <= p_valid_q & ~proj_clear;
      sfd_proj_valid <= p_valid_q & ~proj_clear & (cnt_q != {NVU_SFD_CNT_W{1'b0}});
      if (p_valid_q) begin
        d1_sym_q     <= p_sym_q;
        d1_tpl_q     <= tpl_on_q;
        d1_cnt_q     <= cnt_q;
        np_q         <= cnt_s * p_re_q;
        esum_q       <= e_ext + (p_re_ext <<< 1) + sq_ext;
        d1_sq_q      <= p_sq_q;
        sfd_proj_i   <= re_sat;
        sfd_proj_q   <= im_sat;
        sfd_proj_tpl <= tpl_on_q;
      end
    end
  end

  // ==========================================================================
  // Decision stage 2, thresholds and template state
  // ==========================================================================
  reg [NVU_SFD_THR_W-1:0] thr_a_q;

  // The sum is |T + w|^2, never negative and below 2^41
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NVU_SFD_NP_W-1:0] esum_all = esum_q;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NVU_SFD_E_W-1:0] esum_e = esum_all[NVU_SFD_E_W-1:0];
  reg [NVU_SFD_THR_W-1:0] thr_b_q;

  wire signed [NVU_SFD_Z_W-1:0] z_val = {
    {(NVU_SFD_Z_W - NVU_SFD_NP_W - 8) {np_q[NVU_SFD_NP_W-1]}}, np_q, 8'd0
  };
  wire signed [NVU_SFD_Z_W-1:0] thr_a_s = {{(NVU_SFD_Z_W - NVU_SFD_THR_W) {1'b0}}, thr_a_q};
  wire signed [NVU_SFD_Z_W-1:0] thr_b_s = {{(NVU_SFD_Z_W - NVU_SFD_THR_W) {1'b0}}, thr_b_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      thr_a_q <= {NVU_SFD_THR_W{1'b0}};
      thr_b_q <= {NVU_SFD_THR_W{1'b0}};
    end else begin
      thr_a_q <= thr_end * energy_q;
      thr_b_q <= thr_tern * energy_q;
    end
  end

  assign last_y = np_q;
  assign last_energy = energy_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_valid      <= 1'b0;
      dec_sym        <= {NVU_SFD_IDX_W{1'b0}};
      dec_tpl        <= 1'b0;
      dec_cnt        <= {NVU_SFD_CNT_W{1'b0}};
      dec_depart     <= 1'b0;
      dec_tern       <= NVU_TERN_ZERO;
      dec_y          <= {NVU_SFD_NP_W{1'b0}};
      dec_soft       <= 1'b0;
      dec_ysum       <= {NVU_SFD_YSUM_W{1'b0}};
      dec_energy     <= {NVU_SFD_E_W{1'b0}};
      tpl_on_q       <= 1'b0;
      cnt_q          <= {NVU_SFD_CNT_W{1'b0}};
      energy_q       <= {NVU_SFD_E_W{1'b0}};
      window_power_q <= {NVU_SFD_Q_W{1'b0}};
    end else if (proj_clear) begin
      dec_valid      <= 1'b0;
      tpl_on_q       <= 1'b0;
      cnt_q          <= {NVU_SFD_CNT_W{1'b0}};
      energy_q       <= {NVU_SFD_E_W{1'b0}};
      window_power_q <= {NVU_SFD_Q_W{1'b0}};
    end else begin
      dec_valid <= d1_valid_q;
      if (d1_valid_q) begin
        dec_sym <= d1_sym_q;
        dec_tpl <= d1_tpl_q;
        dec_cnt <= d1_cnt_q;
        dec_depart <= (z_val < thr_a_s);
        dec_tern   <= (z_val > thr_b_s) ? NVU_TERN_POS : (z_val < -thr_b_s) ? NVU_TERN_NEG : NVU_TERN_ZERO;

        // Soft rule
        dec_y <= np_q;
        dec_soft <= soft_pass;
        dec_ysum <= soft_total;
        dec_energy <= energy_q;

        case (mode_q)
          NVU_SFD_MODE_DIFF: begin
            tpl_on_q       <= 1'b0;
            cnt_q          <= {{(NVU_SFD_CNT_W - 1) {1'b0}}, 1'b1};
            energy_q       <= {{(NVU_SFD_E_W - NVU_SFD_WSQ_W) {1'b0}}, d1_sq_q};
            window_power_q <= {{(NVU_SFD_Q_W - NVU_SFD_WSQ_W) {1'b0}}, d1_sq_q};
          end
          NVU_SFD_MODE_FIRST: begin
            tpl_on_q       <= 1'b1;
            cnt_q          <= {{(NVU_SFD_CNT_W - 1) {1'b0}}, 1'b1};
            energy_q       <= {{(NVU_SFD_E_W - NVU_SFD_WSQ_W) {1'b0}}, d1_sq_q};
            window_power_q <= {{(NVU_SFD_Q_W - NVU_SFD_WSQ_W) {1'b0}}, d1_sq_q};
          end
          NVU_SFD_MODE_ADD: begin
            cnt_q          <= cnt_q + 1'b1;
            energy_q       <= esum_e;
            window_power_q <= window_power_q + {{(NVU_SFD_Q_W - NVU_SFD_WSQ_W) {1'b0}}, d1_sq_q};
          end
          default: begin
          end
        endcase
      end
    end
  end

  // ==========================================================================
  // Template read ports
  // ==========================================================================
  assign tpl_energy = energy_q;
  assign tpl_window_power = window_power_q;

  always @(*) begin
    for (k = 0; k < NVU_SFD_DET_LANES; k = k + 1) begin
      det_tpl_i[k*NVU_SFD_TPL_W+:NVU_SFD_TPL_W] = tpl_i[{det_step, k[1:0]}];
      det_tpl_q[k*NVU_SFD_TPL_W+:NVU_SFD_TPL_W] = tpl_q[{det_step, k[1:0]}];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sfd_tpl_data <= {(2 * NVU_CIR_W) {1'b0}};
    end else begin
      sfd_tpl_data <= {
        {(NVU_CIR_W - NVU_SFD_TPL_W) {tpl_q[dem_tpl_addr][NVU_SFD_TPL_W-1]}},
        tpl_q[dem_tpl_addr],
        {(NVU_CIR_W - NVU_SFD_TPL_W) {tpl_i[dem_tpl_addr][NVU_SFD_TPL_W-1]}},
        tpl_i[dem_tpl_addr]
      };
    end
  end

endmodule
