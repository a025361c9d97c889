// ============================================================================
// nvu_sfd_det.v : SFD detection check on the template
// ============================================================================
module nvu_sfd_det (
    clk,
    rst_n,
    det_clear,
    det_begin,
    det_syms,
    det_factor,
    det_spread_l2,
    tpl_wr_first,
    tpl_wr_count,
    tpl_energy,
    tpl_window_power,
    det_step,
    det_tpl_i,
    det_tpl_q,
    det_shift,
    sfd_check_pend,
    sfd_check_pass,
    sfd_restart,
    sfd_abandon
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_sfd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LANES = NVU_SFD_DET_LANES;
  localparam integer POW_W = NVU_SFD_DET_POW_W;
  localparam integer PAIR_W = NVU_SFD_DET_PAIR_W;
  localparam integer V_W = NVU_SFD_DET_V_W;
  localparam integer FV_W = NVU_SFD_DET_FV_W;
  localparam integer CMP_W = NVU_SFD_DET_CMP_W;
  localparam integer GROUP_W = POW_W + 2;
  localparam integer QUIET_W = GROUP_W + 3;
  localparam [2:0] QUIET = NVU_SFD_DET_QUIET[2:0];
  localparam integer STEP_AW = NVU_SFD_DET_STEP_AW;
  localparam integer STEP_LAST_I = NVU_SFD_DET_STEPS - 1;
  localparam [STEP_AW-1:0] STEP_LAST = STEP_LAST_I[STEP_AW-1:0];
  localparam [STEP_AW-1:0] STEP_ENERGY = 4;
  localparam [STEP_AW-1:0] STEP_PRODUCT = 5;
  localparam [STEP_AW-1:0] STEP_SCATTER = 6;
  localparam integer OTHERS_X8_I = 8 * NVU_SFD_DET_OTHERS;
  localparam [8:0] OTHERS_X8 = OTHERS_X8_I[8:0];
  localparam [NVU_SFD_TAP_AW-1:0] CENTRE = NVU_SFD_PRE[NVU_SFD_TAP_AW-1:0];
  localparam [1:0] RECENTRE_MAX = NVU_SFD_RECENTRE_MAX[1:0];
  localparam [NVU_SFD_CNT_W-1:0] AGAIN_MAX = NVU_SFD_DET_AGAIN_MAX[NVU_SFD_CNT_W-1:0];

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;
  input wire det_clear;
  input wire det_begin;
  input wire [NVU_SFD_CNT_W-1:0] det_syms;
  input wire [7:0] det_factor;
  input wire det_spread_l2;

  input wire tpl_wr_first;
  input wire [NVU_SFD_CNT_W-1:0] tpl_wr_count;
  input wire [NVU_SFD_E_W-1:0] tpl_energy;
  input wire [NVU_SFD_Q_W-1:0] tpl_window_power;
  output reg [STEP_AW-1:0] det_step;
  input wire [NVU_SFD_TPL_W*LANES-1:0] det_tpl_i;
  input wire [NVU_SFD_TPL_W*LANES-1:0] det_tpl_q;

  output reg signed [NVU_SFD_TAP_AW:0] det_shift;
  output reg sfd_check_pend;
  output reg sfd_check_pass;
  output reg sfd_restart;
  output reg sfd_abandon;

  integer k;

  // ==========================================================================
  // Trigger on the update that brings the count to SYMS, or twice SYMS
  // ==========================================================================
  reg armed_q;
  reg [1:0] recentres_q;
  reg second_q;
  reg scan_q;
  wire again;

  // The second look also takes an update past 2 SYMS, so a late rearm
  // still gets its look.
  wire [NVU_SFD_CNT_W-1:0] again_count = {det_syms[NVU_SFD_CNT_W-2:0], 1'b0};
  wire look_due = second_q ? (tpl_wr_count >= again_count) : (tpl_wr_count == det_syms);
  wire trigger = sfd_check_pend & armed_q & tpl_wr_first & look_due & ~det_clear;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sfd_check_pend <= 1'b0;
      armed_q        <= 1'b0;
      recentres_q    <= 2'd0;
      second_q       <= 1'b0;
    end else if (det_begin) begin
      sfd_check_pend <= 1'b1;
      armed_q        <= 1'b1;
      recentres_q    <= 2'd0;
      second_q       <= 1'b0;
    end else if (det_clear || sfd_check_pass || sfd_abandon) begin
      sfd_check_pend <= 1'b0;
      armed_q        <= 1'b0;
    end else if (sfd_restart) begin
      armed_q     <= 1'b1;
      recentres_q <= recentres_q + 1'b1;
      second_q    <= 1'b0;
    end else if (again) begin
      armed_q  <= 1'b1;
      second_q <= 1'b1;
    end else if (trigger) begin
      armed_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Template scan, four taps per cycle
  // ==========================================================================
  // The scan starts the cycle after the first chunk is written and keeps
  // ahead of the next window, which rewrites chunk c at the earliest seven
  // cycles after this one.
  reg [NVU_SFD_CNT_W-1:0] count_q;
  reg [  NVU_SFD_E_W-1:0] energy_q;
  reg [  NVU_SFD_Q_W-1:0] window_power_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_q         <= 1'b0;
      det_step       <= {STEP_AW{1'b0}};
      count_q        <= {NVU_SFD_CNT_W{1'b0}};
      energy_q       <= {NVU_SFD_E_W{1'b0}};
      window_power_q <= {NVU_SFD_Q_W{1'b0}};
    end else if (det_clear) begin
      scan_q   <= 1'b0;
      det_step <= {STEP_AW{1'b0}};
    end else if (trigger) begin
      scan_q   <= 1'b1;
      det_step <= {STEP_AW{1'b0}};
      count_q  <= tpl_wr_count;
    end else if (scan_q) begin
      det_step <= det_step + 1'b1;
      if (det_step == STEP_LAST) scan_q <= 1'b0;
      // The decision of the check window has updated E and Q by now
      if (det_step == STEP_ENERGY) begin
        energy_q       <= tpl_energy;
        window_power_q <= tpl_window_power;
      end
    end
  end

  // ==========================================================================
  // Scatter of the windows, V = n Q - E, F V and F E
  // ==========================================================================
  // One step each while the scan runs. V is never negative, because it is
  // the scatter of the windows about their mean.
  reg [V_W-1:0] count_power_q;
  reg [V_W-1:0] scatter_q;
  reg [NVU_SFD_CNT_W-1:0] scatter_count_q;
  reg [FV_W-1:0] noise_q;
  reg [FV_W-1:0] factor_energy_q;

  wire [V_W-1:0] energy_ext = {{(V_W - NVU_SFD_E_W) {1'b0}}, energy_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_power_q   <= {V_W{1'b0}};
      scatter_q       <= {V_W{1'b0}};
      scatter_count_q <= {NVU_SFD_CNT_W{1'b0}};
      noise_q         <= {FV_W{1'b0}};
      factor_energy_q <= {FV_W{1'b0}};
    end else if (scan_q) begin
      if (det_step == STEP_PRODUCT) begin
        count_power_q   <= count_q * window_power_q;
        scatter_count_q <= count_q - 1'b1;
        factor_energy_q <= det_factor * energy_q;
      end
      if (det_step == STEP_SCATTER) scatter_q <= count_power_q - energy_ext;
      if (det_step == STEP_LAST) noise_q <= det_factor * scatter_q;
    end
  end

  // Stage A, taps
  reg a_v_q;
  reg [STEP_AW-1:0] a_step_q;
  reg signed [NVU_SFD_TPL_W-1:0] a_i_q[0:LANES-1];
  reg signed [NVU_SFD_TPL_W-1:0] a_q_q[0:LANES-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_v_q    <= 1'b0;
      a_step_q <= {STEP_AW{1'b0}};
      for (k = 0; k < LANES; k = k + 1) begin
        a_i_q[k] <= {NVU_SFD_TPL_W{1'b0}};
        a_q_q[k] <= {NVU_SFD_TPL_W{1'b0}};
      end
    end else begin
      a_v_q    <= scan_q & ~det_clear;
      a_step_q <= det_step;
      for (k = 0; k < LANES; k = k + 1) begin
        a_i_q[k] <= det_tpl_i[k*NVU_SFD_TPL_W+:NVU_SFD_TPL_W];
        a_q_q[k] <= det_tpl_q[k*NVU_SFD_TPL_W+:NVU_SFD_TPL_W];
      end
    end
  end

  // Stage B, tap powers
  reg b_v_q;
  reg [STEP_AW-1:0] b_step_q;
  reg [POW_W-1:0] b_pow_q[0:LANES-1];
  reg signed [2*NVU_SFD_TPL_W-1:0] sq_i[0:LANES-1];
  reg signed [2*NVU_SFD_TPL_W-1:0] sq_q[0:LANES-1];

  always @(*) begin
    for (k = 0; k < LANES; k = k + 1) begin
      sq_i[k] = a_i_q[k] * a_i_q[k];
      sq_q[k] = a_q_q[k] * a_q_q[k];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_v_q    <= 1'b0;
      b_step_q <= {STEP_AW{1'b0}};
      for (k = 0; k < LANES; k = k + 1) b_pow_q[k] <= {POW_W{1'b0}};
    end else begin
      b_v_q    <= a_v_q & ~det_clear;
      b_step_q <= a_step_q;
      for (k = 0; k < LANES; k = k + 1) begin
        b_pow_q[k] <= $unsigned(sq_i[k]) + $unsigned(sq_q[k]);
      end
    end
  end

  // Stage C, running maximum of the adjacent pairs
  // Candidate k of step s pairs taps 4s + k - 1 and 4s + k, and the lowest
  // pair wins a tie. Every candidate meets the held maximum and the other
  // candidates in parallel, because a chain of compares behind the pair
  // adders leaves no setup margin. Neighbouring candidates compare their
  // outer taps alone.
  reg c_done_q;
  reg [POW_W-1:0] last_pow_q;
  reg [PAIR_W-1:0] pair_q;
  reg [NVU_SFD_TAP_AW-1:0] pair_tap_q;
  wire first_step = (b_step_q == {STEP_AW{1'b0}});

  wire [POW_W-1:0] left_pow[0:LANES-1];
  wire [PAIR_W-1:0] cand_sum[0:LANES-1];
  wire [NVU_SFD_TAP_AW-1:0] cand_tap[0:LANES-1];
  wire [LANES-1:0] cand_new;

  genvar g;
  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_cand
      localparam [1:0] LANE = g;
      wire [NVU_SFD_TAP_AW-1:0] right_tap = {b_step_q, LANE};
      if (g == 0) begin : g_edge
        assign left_pow[g] = last_pow_q;
      end else begin : g_inner
        assign left_pow[g] = b_pow_q[g-1];
      end
      assign cand_sum[g] = left_pow[g] + b_pow_q[g];
      assign cand_tap[g] = (b_pow_q[g] > left_pow[g]) ? right_tap : right_tap - 1'b1;
      assign cand_new[g] = first_step | (cand_sum[g] > pair_q);
    end
  endgenerate

  wire ge_01 = (last_pow_q >= b_pow_q[1]);
  wire ge_12 = (b_pow_q[0] >= b_pow_q[2]);
  wire ge_23 = (b_pow_q[1] >= b_pow_q[3]);
  wire ge_02 = (cand_sum[0] >= cand_sum[2]);
  wire ge_03 = (cand_sum[0] >= cand_sum[3]);
  wire ge_13 = (cand_sum[1] >= cand_sum[3]);

  wire [LANES-1:0] win;
  assign win[0] = ~first_step & cand_new[0] & ge_01 & ge_02 & ge_03;
  assign win[1] = cand_new[1] & (first_step | ~ge_01) & ge_12 & ge_13;
  assign win[2] = cand_new[2] & (first_step | ~ge_02) & ~ge_12 & ge_23;
  assign win[3] = cand_new[3] & (first_step | ~ge_03) & ~ge_13 & ~ge_23;

  reg [PAIR_W-1:0] win_sum;
  reg [NVU_SFD_TAP_AW-1:0] win_tap;

  always @(*) begin
    win_sum = {PAIR_W{1'b0}};
    win_tap = {NVU_SFD_TAP_AW{1'b0}};
    for (k = 0; k < LANES; k = k + 1) begin
      win_sum = win_sum | ({PAIR_W{win[k]}} & cand_sum[k]);
      win_tap = win_tap | ({NVU_SFD_TAP_AW{win[k]}} & cand_tap[k]);
    end
  end

  // Power of the step's aligned group of four taps
  reg c_v_q;
  reg c_first_q;
  reg [GROUP_W-1:0] group_q;

  wire [GROUP_W-1:0] group_sum = ({2'b00, b_pow_q[0]} + {2'b00, b_pow_q[1]})
                               + ({2'b00, b_pow_q[2]} + {2'b00, b_pow_q[3]});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_done_q   <= 1'b0;
      c_v_q      <= 1'b0;
      c_first_q  <= 1'b0;
      last_pow_q <= {POW_W{1'b0}};
      pair_q     <= {PAIR_W{1'b0}};
      pair_tap_q <= {NVU_SFD_TAP_AW{1'b0}};
      group_q    <= {GROUP_W{1'b0}};
    end else begin
      c_done_q  <= b_v_q & (b_step_q == STEP_LAST) & ~det_clear;
      c_v_q     <= b_v_q & ~det_clear;
      c_first_q <= first_step;
      group_q   <= group_sum;
      if (b_v_q) last_pow_q <= b_pow_q[LANES-1];
      if (b_v_q && win != {LANES{1'b0}}) begin
        pair_q     <= win_sum;
        pair_tap_q <= win_tap;
      end
    end
  end

  // Running minimum of the groups, one step behind. The last group meets
  // the verdict stage directly, so the verdict keeps its cycle.
  reg [GROUP_W-1:0] quiet_min_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_min_q <= {GROUP_W{1'b0}};
    end else if (c_v_q && (c_first_q || group_q < quiet_min_q)) begin
      quiet_min_q <= group_q;
    end
  end

  // ==========================================================================
  // Noise and position tests
  // ==========================================================================
  reg d_v_q;
  reg [CMP_W-1:0] lhs_q;
  reg [FV_W-1:0] others_lhs_q;
  reg [NVU_SFD_TAP_AW-1:0] d_tap_q;
  reg d_zero_q;
  reg d_quiet_q;

  wire [CMP_W-9:0] pair_scaled = scatter_count_q * pair_q;
  wire [CMP_W-1:0] rhs = {{(CMP_W - FV_W) {1'b0}}, noise_q};

  // The other taps give the second noise figure, 240 S >= F (E - S), taken
  // as (240 + F) S >= F E so that no subtraction precedes the products.
  wire [8:0] factor_sum = OTHERS_X8 + {1'b0, det_factor};

  // Some aligned group of four taps must also stay quiet, at most S / QUIET.
  // V cancels everything that is the same in every window, so a template of
  // the code sidelobes of a path just outside the window passes the scatter
  // test. Sidelobes fill every group, while paths within 16 samples leave
  // the far side of the window clear.
  wire [QUIET_W-1:0] pair_ext = {{(QUIET_W - PAIR_W) {1'b0}}, pair_q};
  wire [QUIET_W-1:0] quiet_held = QUIET * quiet_min_q;
  wire [QUIET_W-1:0] quiet_last = QUIET * group_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_v_q        <= 1'b0;
      lhs_q        <= {CMP_W{1'b0}};
      others_lhs_q <= {FV_W{1'b0}};
      d_tap_q      <= {NVU_SFD_TAP_AW{1'b0}};
      d_zero_q     <= 1'b1;
      d_quiet_q    <= 1'b0;
    end else begin
      d_v_q        <= c_done_q & ~det_clear;
      lhs_q        <= {pair_scaled, 8'd0};
      others_lhs_q <= factor_sum * pair_q;
      d_tap_q      <= pair_tap_q;
      d_zero_q     <= (pair_q == {PAIR_W{1'b0}});
      d_quiet_q    <= (quiet_held <= pair_ext) | (quiet_last <= pair_ext);
    end
  end

  // The pair must stand above either noise figure. The scatter also takes
  // every change between windows, such as the SFD symbols that enter the
  // template of a short preamble, and the other taps also take the other
  // paths of a multipath channel, so each covers the case that the other
  // overstates.
  wire above_scatter = (lhs_q >= rhs);
  wire above_others = (others_lhs_q >= factor_energy_q);
  wire found = (above_scatter | above_others) & d_quiet_q & ~d_zero_q;
  // The pass window runs from L/2 taps before to 3L/2 taps after tap 16,
  // because the path can lie anywhere in the peak slot of taps 16 to 15 + L.
  wire [NVU_SFD_TAP_AW-1:0] pass_lo = det_spread_l2 ? CENTRE - 5'd1 : CENTRE - 5'd2;
  wire [NVU_SFD_TAP_AW-1:0] pass_hi = det_spread_l2 ? CENTRE + 5'd3 : CENTRE + 5'd6;
  wire centred = (d_tap_q >= pass_lo) & (d_tap_q <= pass_hi);
  wire may_move = (recentres_q < RECENTRE_MAX);
  wire verdict = d_v_q & ~det_clear;

  // A miss at the first look waits for a template of twice the length
  assign again = verdict & ~found & ~second_q & (det_syms <= AGAIN_MAX);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sfd_check_pass <= 1'b0;
      sfd_restart    <= 1'b0;
      sfd_abandon    <= 1'b0;
      det_shift      <= {(NVU_SFD_TAP_AW + 1) {1'b0}};
    end else begin
      sfd_check_pass <= verdict & found & centred;
      sfd_restart    <= verdict & found & ~centred & may_move;
      sfd_abandon    <= verdict & ~(found & (centred | may_move)) & ~again;
      if (verdict) det_shift <= $signed({1'b0, d_tap_q}) - $signed({1'b0, CENTRE});
    end
  end

endmodule
