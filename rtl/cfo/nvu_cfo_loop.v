// ============================================================================
// nvu_cfo_loop.v : coarse estimate, carrier loop filter and NCO word
// ============================================================================
module nvu_cfo_loop (
    clk,
    rst_n,
    seq_rx_start,
    cfg_nco_init,
    loop_flush,
    loop_begin,
    loop_restart,
    loop_coarse,
    loop_track,
    loop_rs,
    loop_rb,
    loop_blk_len,
    loop_coarse_len,
    loop_wide,
    loop_kp,
    loop_ki,
    sfd_proj_valid,
    sfd_proj_i,
    sfd_proj_q,
    sfd_proj_tpl,
    sts_part_valid,
    sts_part_i,
    sts_part_q,
    dem_phase_valid,
    dem_phase_err,
    cfo_nco_word,
    cfo_nco_load,
    loop_coarse_load,
    loop_word_f,
    fit_take,
    fit_source,
    fit_angle,
    fit_weight_h,
    fit_weight_g,
    fit_load,
    fit_word
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_cfo_defs.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "nvu_cfo_weights.vh"

  localparam integer TAG_W = 2;
  localparam [TAG_W-1:0] TAG_COARSE = 2'd0;
  localparam [TAG_W-1:0] TAG_BLOCK = 2'd1;
  localparam [TAG_W-1:0] TAG_STS = 2'd2;
  localparam [TAG_W-1:0] TAG_DEM = 2'd3;
  localparam integer EXT_W = NVU_CFO_PROJ_W + 1;
  localparam [NVU_CFO_MAG_W-1:0] COARSE_MIN_MAG = NVU_CFO_COARSE_MIN[NVU_CFO_MAG_W-1:0];
  localparam integer UPD_TOP = NVU_CFO_GEAR_UPD * (2 ** (NVU_CFO_GEAR_MAX - 1));
  localparam [NVU_CFO_UPD_W-1:0] UPD_MAX = UPD_TOP[NVU_CFO_UPD_W-1:0];
  localparam [NVU_CFO_UPD_W-1:0] UPD_GEAR = NVU_CFO_GEAR_UPD[NVU_CFO_UPD_W-1:0];
  localparam [NVU_CFO_UPD_W-1:0] UPD_WIDE = NVU_CFO_WIDE_UPD[NVU_CFO_UPD_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire seq_rx_start;
  input wire [NVU_NCO_W-1:0] cfg_nco_init;

  // Unit control
  input wire loop_flush;
  input wire loop_begin;
  input wire loop_restart;
  input wire loop_coarse;
  input wire loop_track;
  input wire [NVU_CFO_RECIP_W-1:0] loop_rs;
  input wire [NVU_CFO_RECIP_W-1:0] loop_rb;
  input wire [NVU_CFO_BLK_W-1:0] loop_blk_len;
  input wire [NVU_CFO_COARSE_W-1:0] loop_coarse_len;
  input wire loop_wide;
  input wire [NVU_CFO_SHIFT_W-1:0] loop_kp;
  input wire [NVU_CFO_SHIFT_W-1:0] loop_ki;

  // Phase-detector sources
  input wire sfd_proj_valid;
  input wire [NVU_CFO_PROJ_W-1:0] sfd_proj_i;
  input wire [NVU_CFO_PROJ_W-1:0] sfd_proj_q;
  input wire sfd_proj_tpl;
  input wire sts_part_valid;
  // Chain 1 carries the same carrier and is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [2*NVU_CFO_PROJ_W-1:0] sts_part_i;
  input wire [2*NVU_CFO_PROJ_W-1:0] sts_part_q;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire dem_phase_valid;
  input wire [NVU_CFO_ANG_W-1:0] dem_phase_err;

  // NCO word and estimate
  output wire [NVU_NCO_W-1:0] cfo_nco_word;
  output wire cfo_nco_load;
  output reg loop_coarse_load;
  output reg [NVU_NCO_W-1:0] loop_word_f;

  // Accepted updates for the offset fit
  output wire fit_take;
  output wire fit_source;
  output wire [NVU_CFO_ANG_W-1:0] fit_angle;
  output reg [NVU_CFO_FIT_WT_W-1:0] fit_weight_h;
  output reg [NVU_CFO_FIT_WT_W-1:0] fit_weight_g;

  // Fitted word after each finish with a slope
  input wire fit_load;
  input wire [NVU_NCO_W-1:0] fit_word;

  // ==========================================================================
  // Coarse sum of DIFF projections
  // ==========================================================================
  wire signed [EXT_W-1:0] proj_i = {sfd_proj_i[NVU_CFO_PROJ_W-1], sfd_proj_i};
  wire signed [EXT_W-1:0] proj_q = {sfd_proj_q[NVU_CFO_PROJ_W-1], sfd_proj_q};
  wire coarse_take = loop_coarse & sfd_proj_valid & ~sfd_proj_tpl;

  reg signed [NVU_CFO_IN_W-1:0] diff_i_q;
  reg signed [NVU_CFO_IN_W-1:0] diff_q_q;
  reg [NVU_CFO_COARSE_W-1:0] diff_cnt_q;
  reg diff_go_q;

  // The sums start at K/2 to give back the half LSB per part that the
  // projections lose to truncation, so the CORDIC takes them as they stand.
  wire [NVU_CFO_COARSE_W-1:0] coarse_last = loop_coarse_len - 1'b1;
  wire signed [NVU_CFO_IN_W-1:0] diff_start = {
    {(NVU_CFO_IN_W - NVU_CFO_COARSE_W + 1) {1'b0}}, loop_coarse_len[NVU_CFO_COARSE_W-1:1]
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diff_i_q   <= {NVU_CFO_IN_W{1'b0}};
      diff_q_q   <= {NVU_CFO_IN_W{1'b0}};
      diff_cnt_q <= {NVU_CFO_COARSE_W{1'b0}};
      diff_go_q  <= 1'b0;
    end else if (loop_begin || loop_flush) begin
      diff_i_q   <= diff_start;
      diff_q_q   <= diff_start;
      diff_cnt_q <= {NVU_CFO_COARSE_W{1'b0}};
      diff_go_q  <= 1'b0;
    end else begin
      diff_go_q <= coarse_take & (diff_cnt_q == coarse_last);
      if (coarse_take && diff_cnt_q != loop_coarse_len) begin
        diff_i_q   <= diff_i_q + {{(NVU_CFO_IN_W - EXT_W) {proj_i[EXT_W-1]}}, proj_i};
        diff_q_q   <= diff_q_q + {{(NVU_CFO_IN_W - EXT_W) {proj_q[EXT_W-1]}}, proj_q};
        diff_cnt_q <= diff_cnt_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Projection blocks, polarity removed by the sign of the real part
  // ==========================================================================
  wire block_take = loop_track & sfd_proj_valid & sfd_proj_tpl;
  wire flip = proj_i[EXT_W-1];
  wire signed [EXT_W-1:0] pol_i = flip ? -proj_i : proj_i;
  wire signed [EXT_W-1:0] pol_q = flip ? -proj_q : proj_q;

  reg signed [NVU_CFO_IN_W-1:0] blk_i_q;
  reg signed [NVU_CFO_IN_W-1:0] blk_q_q;
  reg [NVU_CFO_BLK_W-1:0] blk_cnt_q;
  reg blk_go_q;

  wire blk_last = (blk_cnt_q == loop_blk_len - 1'b1);
  wire signed [NVU_CFO_IN_W-1:0] blk_i_base = blk_go_q ? {NVU_CFO_IN_W{1'b0}} : blk_i_q;
  wire signed [NVU_CFO_IN_W-1:0] blk_q_base = blk_go_q ? {NVU_CFO_IN_W{1'b0}} : blk_q_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blk_i_q   <= {NVU_CFO_IN_W{1'b0}};
      blk_q_q   <= {NVU_CFO_IN_W{1'b0}};
      blk_cnt_q <= {NVU_CFO_BLK_W{1'b0}};
      blk_go_q  <= 1'b0;
    end else if (loop_begin || loop_flush || loop_restart) begin
      blk_i_q   <= {NVU_CFO_IN_W{1'b0}};
      blk_q_q   <= {NVU_CFO_IN_W{1'b0}};
      blk_cnt_q <= {NVU_CFO_BLK_W{1'b0}};
      blk_go_q  <= 1'b0;
    end else begin
      blk_go_q <= block_take & blk_last;
      if (block_take) begin
        blk_i_q   <= blk_i_base + {{(NVU_CFO_IN_W - EXT_W) {pol_i[EXT_W-1]}}, pol_i};
        blk_q_q   <= blk_q_base + {{(NVU_CFO_IN_W - EXT_W) {pol_q[EXT_W-1]}}, pol_q};
        blk_cnt_q <= blk_last ? {NVU_CFO_BLK_W{1'b0}} : blk_cnt_q + 1'b1;
      end else if (blk_go_q) begin
        blk_i_q <= {NVU_CFO_IN_W{1'b0}};
        blk_q_q <= {NVU_CFO_IN_W{1'b0}};
      end
    end
  end

  // ==========================================================================
  // Template weights of the block
  // ==========================================================================
  // The template adds each window it is projected against, so its phase moves
  // by about 1/(n+1) of the angle of a projection onto n windows. The fit
  // adds that movement back from these weights.
  localparam [NVU_CFO_FIT_TPL_W-1:0] TPL_FULL = NVU_CFO_FIT_TPL_MAX[NVU_CFO_FIT_TPL_W-1:0];
  localparam integer WSUM_W = NVU_CFO_FIT_WT_W + 3;

  reg [NVU_CFO_FIT_TPL_W-1:0] tpl_cnt_q;
  reg [WSUM_W-1:0] wsum_h_q;
  reg [WSUM_W-1:0] wsum_g_q;

  wire [NVU_CFO_FIT_TPL_W-1:0] tpl_next = (tpl_cnt_q == TPL_FULL) ? TPL_FULL : tpl_cnt_q + 1'b1;
  wire [WSUM_W-1:0] wsum_h_base = blk_go_q ? {WSUM_W{1'b0}} : wsum_h_q;
  wire [WSUM_W-1:0] wsum_g_base = blk_go_q ? {WSUM_W{1'b0}} : wsum_g_q;
  wire [WSUM_W-1:0] weight_now = {3'b000, fit_weight(tpl_next)};
  // The block sums stay within the weight width, the inner sum after its shift
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WSUM_W-1:0] wsum_g_mean = (loop_blk_len == 4'd8) ? (wsum_g_q >> 3) :
                                  (loop_blk_len == 4'd4) ? (wsum_g_q >> 2) :
                                  (loop_blk_len == 4'd2) ? (wsum_g_q >> 1) : wsum_g_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tpl_cnt_q    <= {NVU_CFO_FIT_TPL_W{1'b0}};
      wsum_h_q     <= {WSUM_W{1'b0}};
      wsum_g_q     <= {WSUM_W{1'b0}};
      fit_weight_h <= {NVU_CFO_FIT_WT_W{1'b0}};
      fit_weight_g <= {NVU_CFO_FIT_WT_W{1'b0}};
    end else if (loop_begin || loop_flush || loop_restart) begin
      tpl_cnt_q <= {NVU_CFO_FIT_TPL_W{1'b0}};
      wsum_h_q  <= {WSUM_W{1'b0}};
      wsum_g_q  <= {WSUM_W{1'b0}};
    end else begin
      if (block_take) begin
        tpl_cnt_q <= tpl_next;
        wsum_g_q  <= wsum_g_base + wsum_h_base;
        wsum_h_q  <= wsum_h_base + weight_now;
      end else if (blk_go_q) begin
        wsum_h_q <= {WSUM_W{1'b0}};
        wsum_g_q <= {WSUM_W{1'b0}};
      end
      if (blk_go_q) begin
        fit_weight_h <= wsum_h_q[NVU_CFO_FIT_WT_W-1:0];
        fit_weight_g <= wsum_g_mean[NVU_CFO_FIT_WT_W-1:0];
      end
    end
  end

  // ==========================================================================
  // STS and data sources
  // ==========================================================================
  reg sts_go_q;
  reg signed [NVU_CFO_IN_W-1:0] sts_i_q;
  reg signed [NVU_CFO_IN_W-1:0] sts_q_q;
  reg dem_go_q;
  reg [NVU_CFO_ANG_W-1:0] dem_err_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sts_go_q  <= 1'b0;
      sts_i_q   <= {NVU_CFO_IN_W{1'b0}};
      sts_q_q   <= {NVU_CFO_IN_W{1'b0}};
      dem_go_q  <= 1'b0;
      dem_err_q <= {NVU_CFO_ANG_W{1'b0}};
    end else begin
      sts_go_q <= loop_track & sts_part_valid & ~loop_flush;
      dem_go_q <= loop_track & dem_phase_valid & ~loop_flush;
      if (sts_part_valid) begin
        sts_i_q <= {
          {(NVU_CFO_IN_W - NVU_CFO_PROJ_W) {sts_part_i[NVU_CFO_PROJ_W-1]}},
          sts_part_i[NVU_CFO_PROJ_W-1:0]
        };
        sts_q_q <= {
          {(NVU_CFO_IN_W - NVU_CFO_PROJ_W) {sts_part_q[NVU_CFO_PROJ_W-1]}},
          sts_part_q[NVU_CFO_PROJ_W-1:0]
        };
      end
      if (dem_phase_valid) dem_err_q <= dem_phase_err;
    end
  end

  // ==========================================================================
  // Angle
  // ==========================================================================
  // Coarse and block sums never meet, because the coarse sum ends before the
  // fine loop starts. A block wins over an STS value in the same cycle.
  wire cordic_valid = diff_go_q | blk_go_q | sts_go_q;
  wire [TAG_W-1:0] cordic_tag = diff_go_q ? TAG_COARSE : blk_go_q ? TAG_BLOCK : TAG_STS;
  wire [NVU_CFO_IN_W-1:0] cordic_x = diff_go_q ? diff_i_q : blk_go_q ? blk_i_q : sts_i_q;
  wire [NVU_CFO_IN_W-1:0] cordic_y = diff_go_q ? diff_q_q : blk_go_q ? blk_q_q : sts_q_q;
  wire angle_valid;
  wire [TAG_W-1:0] angle_tag;
  wire [NVU_CFO_ANG_W-1:0] angle;
  wire [NVU_CFO_MAG_W-1:0] magnitude;

  nvu_cfo_cordic u_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (loop_flush | loop_restart),
      .in_valid (cordic_valid),
      .in_tag   (cordic_tag),
      .in_x     (cordic_x),
      .in_y     (cordic_y),
      .out_valid(angle_valid),
      .out_tag  (angle_tag),
      .out_angle(angle),
      .out_mag  (magnitude)
  );

  // ==========================================================================
  // Block magnitude gate
  // ==========================================================================
  // A block far below the running mean magnitude carries no phase, as for an
  // SFD symbol of polarity 0, so it is dropped before it reaches the loop.
  reg [NVU_CFO_MAG_W-1:0] mag_avg_q;

  wire block_out = angle_valid & (angle_tag == TAG_BLOCK);
  wire [NVU_CFO_MAG_W+1:0] mag_x4 = {magnitude, 2'b00};
  wire block_weak = block_out & (mag_x4 < {2'b00, mag_avg_q});
  wire signed [NVU_CFO_MAG_W:0] mag_diff = $signed({1'b0, magnitude}) - $signed({1'b0, mag_avg_q});
  // The step is at most an eighth of the magnitude, so its top bit is a sign copy
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [NVU_CFO_MAG_W:0] mag_step = mag_diff >>> 3;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mag_avg_q <= {NVU_CFO_MAG_W{1'b0}};
    end else if (loop_begin || loop_restart) begin
      mag_avg_q <= {NVU_CFO_MAG_W{1'b0}};
    end else if (block_out && !block_weak) begin
      if (mag_avg_q == {NVU_CFO_MAG_W{1'b0}}) begin
        mag_avg_q <= magnitude;
      end else begin
        mag_avg_q <= mag_avg_q + mag_step[NVU_CFO_MAG_W-1:0];
      end
    end
  end

  // ==========================================================================
  // Frequency error, one multiplier stage
  // ==========================================================================
  // The first STS partial sum of a frame sets the phase reference of the
  // later ones and is not an update. A data value that meets a CORDIC angle
  // is dropped.
  reg sts_ref_seen_q;
  reg [NVU_CFO_ANG_W-1:0] sts_ref_q;

  wire sts_out = angle_valid & (angle_tag == TAG_STS);
  wire sts_first = sts_out & ~sts_ref_seen_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sts_ref_seen_q <= 1'b0;
      sts_ref_q      <= {NVU_CFO_ANG_W{1'b0}};
    end else if (loop_begin || loop_restart) begin
      sts_ref_seen_q <= 1'b0;
    end else if (sts_first) begin
      sts_ref_seen_q <= 1'b1;
      sts_ref_q      <= angle;
    end
  end

  // The first STS partial sum is a fit point of angle zero
  assign fit_take   = ((block_out & ~block_weak) | sts_out) & ~loop_flush;
  assign fit_source = sts_out;
  assign fit_angle  = ~sts_out ? angle : sts_first ? {NVU_CFO_ANG_W{1'b0}} : angle - sts_ref_q;

  // A coarse sum of a few LSB has no usable angle, so the coarse step is zero
  wire [NVU_CFO_MAG_W-1:0] coarse_floor = {
    {(NVU_CFO_MAG_W - NVU_CFO_COARSE_W) {1'b0}}, loop_coarse_len
  } * COARSE_MIN_MAG;
  wire coarse_weak = angle_valid & (angle_tag == TAG_COARSE) & (magnitude < coarse_floor);

  wire use_dem = dem_go_q & ~angle_valid;
  wire err_valid = (angle_valid & ~block_weak & ~sts_first) | use_dem;
  wire [TAG_W-1:0] err_tag = angle_valid ? angle_tag : TAG_DEM;
  wire signed [NVU_CFO_ANG_W-1:0] err_angle = ~angle_valid ? dem_err_q :
                                              coarse_weak ? {NVU_CFO_ANG_W{1'b0}} :
                                              sts_out ? angle - sts_ref_q : angle;
  wire [NVU_CFO_RECIP_W-1:0] err_recip = (err_tag == TAG_COARSE) ? loop_rs :
                                         (err_tag == TAG_BLOCK) ? loop_rb :
                                         (err_tag == TAG_STS) ? NVU_CFO_RB_STS : NVU_CFO_RB_DEM;

  reg prod_v_q;
  reg [TAG_W-1:0] prod_tag_q;
  reg signed [NVU_CFO_PROD_W-1:0] prod_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prod_v_q   <= 1'b0;
      prod_tag_q <= {TAG_W{1'b0}};
    end else begin
      prod_v_q   <= err_valid & ~loop_flush;
      prod_tag_q <= err_tag;
    end
  end

  always @(posedge clk) begin
    prod_q <= err_angle * $signed({1'b0, err_recip});
  end

  // ==========================================================================
  // Gear and shifted terms
  // ==========================================================================
  reg [NVU_CFO_UPD_W-1:0] upd_cnt_q;
  reg [NVU_CFO_GEAR_W-1:0] gear_q;
  reg [NVU_CFO_SHIFT_W-1:0] last_sp_q;
  reg [NVU_CFO_SHIFT_W-1:0] last_si_q;
  reg [NVU_CFO_SHIFT_W:0] gear_sp_q;
  reg [NVU_CFO_SHIFT_W:0] gear_si_q;

  // The last gear keeps sp at least two below si. Blocks and STS sums reach
  // the NCO 74 to 193 cycles late, where a smaller gap leaves the loop undamped.
  wire [NVU_CFO_SHIFT_W-1:0] last_si = (loop_ki < NVU_CFO_LAST_SI_MIN) ? NVU_CFO_LAST_SI_MIN : loop_ki;
  wire [NVU_CFO_SHIFT_W-1:0] last_sp_top = last_si - NVU_CFO_LAST_GAP;
  wire [NVU_CFO_SHIFT_W-1:0] last_sp_low = (loop_kp < NVU_CFO_LAST_SP_MIN) ? NVU_CFO_LAST_SP_MIN : loop_kp;
  wire [NVU_CFO_SHIFT_W-1:0] last_sp = (last_sp_low > last_sp_top) ? last_sp_top : last_sp_low;

  // KP and KI are stable through an operation, so one register stage costs nothing
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_sp_q <= NVU_CFO_KP_DEF;
      last_si_q <= NVU_CFO_KI_DEF;
    end else begin
      last_sp_q <= last_sp;
      last_si_q <= last_si;
    end
  end

  // The first updates of the 31-chip modes take fixed shifts, whatever KP and KI
  wire upd_first = (upd_cnt_q == {NVU_CFO_UPD_W{1'b0}});
  wire wide = loop_wide & (upd_cnt_q < UPD_WIDE);
  wire [NVU_CFO_SHIFT_W:0] sp_pilot =
      ~wide ? gear_sp_q : upd_first ? NVU_CFO_WIDE_SP0 : NVU_CFO_WIDE_SP;
  wire [NVU_CFO_SHIFT_W:0] si_pilot =
      ~wide ? gear_si_q : upd_first ? NVU_CFO_WIDE_SI0 : NVU_CFO_WIDE_SI;

  // Data updates take fixed shifts. The data phase reaches the loop 125 to 350
  // cycles late, where smaller shifts, such as KP 2 and KI 4, are unstable.
  wire data_step = (prod_tag_q == TAG_DEM);
  wire [NVU_CFO_SHIFT_W:0] sp = data_step ? NVU_CFO_DATA_SP : sp_pilot;
  wire [NVU_CFO_SHIFT_W:0] si = data_step ? NVU_CFO_DATA_SI : si_pilot;

  // The 16 product bits below the error only carry into it
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [NVU_CFO_PROD_W-1:0] prod_ferr = prod_q >>> 16;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [NVU_CFO_FERR_W-1:0] ferr = prod_ferr[NVU_CFO_FERR_W-1:0];

  reg step_v_q;
  reg [TAG_W-1:0] step_tag_q;
  reg signed [NVU_CFO_FERR_W-1:0] step_full_q;
  reg signed [NVU_CFO_FERR_W-1:0] step_p_q;
  reg signed [NVU_CFO_FERR_W-1:0] step_i_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_v_q   <= 1'b0;
      step_tag_q <= {TAG_W{1'b0}};
    end else begin
      step_v_q   <= prod_v_q & ~loop_flush;
      step_tag_q <= prod_tag_q;
    end
  end

  // Both shifts round half up, because a floored shift settles the loop on a
  // phase error whose proportional term would bias F against W.
  wire signed [NVU_CFO_FERR_W:0] ferr_ext = {ferr[NVU_CFO_FERR_W-1], ferr};
  wire signed [NVU_CFO_FERR_W:0] half_p = (sp == 5'd0) ? {(NVU_CFO_FERR_W + 1) {1'b0}} : ({{NVU_CFO_FERR_W{1'b0}}, 1'b1} <<< (sp - 5'd1));
  wire signed [NVU_CFO_FERR_W:0] half_i = (si == 5'd0) ? {(NVU_CFO_FERR_W + 1) {1'b0}} : ({{NVU_CFO_FERR_W{1'b0}}, 1'b1} <<< (si - 5'd1));
  // The shifted sums fit the error width again
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [NVU_CFO_FERR_W:0] round_p = (ferr_ext + half_p) >>> sp;
  wire signed [NVU_CFO_FERR_W:0] round_i = (ferr_ext + half_i) >>> si;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    step_full_q <= ferr;
    step_p_q    <= round_p[NVU_CFO_FERR_W-1:0];
    step_i_q    <= round_i[NVU_CFO_FERR_W-1:0];
  end

  // ==========================================================================
  // Loop filter and NCO word
  // ==========================================================================
  reg [NVU_NCO_W-1:0] word_q;
  reg [NVU_NCO_W-1:0] word_c_q;
  reg signed [NVU_CFO_INT_W-1:0] int_q;
  reg load_q;

  wire signed [NVU_CFO_INT_W-1:0] int_next = int_q + {{(NVU_CFO_INT_W - NVU_CFO_FERR_W) {step_i_q[NVU_CFO_FERR_W-1]}}, step_i_q};
  wire [NVU_NCO_W-1:0] step_p_ext = {
    {(NVU_NCO_W - NVU_CFO_FERR_W) {step_p_q[NVU_CFO_FERR_W-1]}}, step_p_q
  };
  wire [NVU_NCO_W-1:0] step_full_ext = {
    {(NVU_NCO_W - NVU_CFO_FERR_W) {step_full_q[NVU_CFO_FERR_W-1]}}, step_full_q
  };
  wire [NVU_NCO_W-1:0] freq_next = word_c_q + int_next[NVU_NCO_W-1:0];
  wire [NVU_NCO_W-1:0] coarse_next = word_q + step_full_ext;
  wire step_coarse = step_v_q & (step_tag_q == TAG_COARSE);
  wire step_fine = step_v_q & (step_tag_q != TAG_COARSE) & loop_track;

  // A fit load sets I so that F = Wc + I holds the fitted word
  wire [NVU_NCO_W-1:0] fit_offset = fit_word - word_c_q;
  wire signed [NVU_CFO_INT_W-1:0] fit_int = {
    {(NVU_CFO_INT_W - NVU_NCO_W) {fit_offset[NVU_NCO_W-1]}}, fit_offset
  };
  wire fit_apply = fit_load & loop_track;

  // Gear g >= 1 starts at update 2^(g+2), so every gear lasts twice as long as
  // the one before, as does the settling of its shifts. With a fixed length
  // per gear, the slow last gears of a large KI cannot hold what is left.
  wire upd_take = step_fine & ~fit_apply & ~loop_flush;
  wire upd_count = upd_take & (upd_cnt_q != UPD_MAX);
  wire [NVU_CFO_UPD_W-1:0] upd_next = upd_cnt_q + 1'b1;
  wire gear_up = upd_count & ((upd_next & upd_cnt_q) == {NVU_CFO_UPD_W{1'b0}}) & (upd_next >= UPD_GEAR);
  wire gear_clear = seq_rx_start | loop_begin;
  wire [NVU_CFO_GEAR_W-1:0] gear_next = gear_clear ? {NVU_CFO_GEAR_W{1'b0}} : gear_q + {{(NVU_CFO_GEAR_W - 1) {1'b0}}, gear_up};
  wire [NVU_CFO_SHIFT_W:0] gear_sp_raw = NVU_CFO_GEAR0_SP + NVU_CFO_GEAR_SP_UP * {1'b0, gear_next};
  wire [NVU_CFO_SHIFT_W:0] gear_si_raw = NVU_CFO_GEAR0_SI + NVU_CFO_GEAR_SI_UP * {1'b0, gear_next};
  wire [NVU_CFO_SHIFT_W:0] gear_sp_next = (gear_sp_raw > {1'b0, last_sp_q}) ? {1'b0, last_sp_q} : gear_sp_raw;
  wire [NVU_CFO_SHIFT_W:0] gear_si_next = (gear_si_raw > {1'b0, last_si_q}) ? {1'b0, last_si_q} : gear_si_raw;

  // The shifts of the gear are registered with the count, so the shift
  // selection below starts from flops.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gear_q    <= {NVU_CFO_GEAR_W{1'b0}};
      gear_sp_q <= NVU_CFO_GEAR0_SP;
      gear_si_q <= NVU_CFO_GEAR0_SI;
    end else begin
      gear_q    <= gear_next;
      gear_sp_q <= gear_sp_next;
      gear_si_q <= gear_si_next;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q           <= {NVU_NCO_W{1'b0}};
      word_c_q         <= {NVU_NCO_W{1'b0}};
      loop_word_f      <= {NVU_NCO_W{1'b0}};
      int_q            <= {NVU_CFO_INT_W{1'b0}};
      upd_cnt_q        <= {NVU_CFO_UPD_W{1'b0}};
      load_q           <= 1'b0;
      loop_coarse_load <= 1'b0;
    end else if (seq_rx_start) begin
      word_q           <= cfg_nco_init;
      word_c_q         <= cfg_nco_init;
      loop_word_f      <= cfg_nco_init;
      int_q            <= {NVU_CFO_INT_W{1'b0}};
      upd_cnt_q        <= {NVU_CFO_UPD_W{1'b0}};
      load_q           <= 1'b0;
      loop_coarse_load <= 1'b0;
    end else if (loop_begin) begin
      word_c_q         <= word_q;
      loop_word_f      <= word_q;
      int_q            <= {NVU_CFO_INT_W{1'b0}};
      upd_cnt_q        <= {NVU_CFO_UPD_W{1'b0}};
      load_q           <= 1'b0;
      loop_coarse_load <= 1'b0;
    end else begin
      load_q           <= 1'b0;
      loop_coarse_load <= 1'b0;
      if (step_coarse && !loop_flush) begin
        word_q           <= coarse_next;
        word_c_q         <= coarse_next;
        loop_word_f      <= coarse_next;
        load_q           <= 1'b1;
        loop_coarse_load <= 1'b1;
      end else if (fit_apply && !loop_flush) begin
        // An update that meets a fit load is dropped and not counted
        int_q       <= fit_int;
        loop_word_f <= fit_word;
        word_q      <= fit_word;
        load_q      <= 1'b1;
      end else if (step_fine && !loop_flush) begin
        int_q       <= int_next;
        loop_word_f <= freq_next;
        word_q      <= freq_next + step_p_ext;
        load_q      <= 1'b1;
        if (upd_count) upd_cnt_q <= upd_next;
      end
    end
  end

  assign cfo_nco_word = seq_rx_start ? cfg_nco_init : word_q;
  assign cfo_nco_load = seq_rx_start | load_q;

endmodule
