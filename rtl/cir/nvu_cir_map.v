// ============================================================================
// nvu_cir_map.v : input alignment, slips and lane entry map
// ============================================================================
module nvu_cir_map (
    clk,
    rst_n,
    seq_abort,
    kill,
    start_take,
    st_arm,
    st_run,
    mode_l4,
    mode_long,
    rfe_i,
    rfe_q,
    rfe_valid,
    rfe_cyc,
    sfd_acc_time,
    sfd_acc_freeze,
    sfd_acc_resume,
    sfd_confirm,
    sfd_cancel,
    cfo_slip,
    cfo_slip_dir,
    cfo_slip_lane,
    s0_start,
    s0_cancel,
    map_hit,
    map_stop,
    map_quiet,
    op_act,
    op_ent,
    op_vi,
    op_vq,
    op_rep,
    clr_v,
    clr_ent,
    park_v,
    park_ent,
    park_vi,
    park_vq,
    park_rep,
    acc_count,
    skip_count,
    slip_defer
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_cir_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LN = NVU_LANES;
  localparam integer SW = NVU_SMP_W;
  localparam integer EW = NVU_CIR_ENT_W;
  localparam integer PW = NVU_CIR_POS_W;
  localparam integer VW = NVU_CIR_OPV_W;
  localparam integer OW = NVU_CIR_OFF_W;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;
  input wire seq_abort;
  input wire kill;
  input wire start_take;
  input wire st_arm;
  input wire st_run;
  input wire mode_l4;
  input wire mode_long;

  input wire [LN*SW-1:0] rfe_i;
  input wire [LN*SW-1:0] rfe_q;
  input wire rfe_valid;
  input wire [NVU_CYC_W-1:0] rfe_cyc;

  input wire [NVU_SMPT_W-1:0] sfd_acc_time;
  input wire sfd_acc_freeze;
  input wire sfd_acc_resume;
  input wire sfd_confirm;
  input wire sfd_cancel;
  input wire cfo_slip;
  input wire cfo_slip_dir;
  input wire [NVU_LANE_W-1:0] cfo_slip_lane;

  output reg s0_start;
  output reg s0_cancel;
  output wire map_hit;
  output wire map_stop;
  output wire map_quiet;

  output reg [LN-1:0] op_act;
  output reg [LN*EW-1:0] op_ent;
  output reg [LN*VW-1:0] op_vi;
  output reg [LN*VW-1:0] op_vq;
  output reg [LN-1:0] op_rep;
  output reg clr_v;
  output reg [EW-1:0] clr_ent;
  output reg park_v;
  output reg [EW-1:0] park_ent;
  output reg [VW-1:0] park_vi;
  output reg [VW-1:0] park_vq;
  output reg park_rep;

  output reg [NVU_ACCCNT_W-1:0] acc_count;
  output reg [NVU_ACCCNT_W-1:0] skip_count;
  output reg slip_defer;

  // ==========================================================================
  // Input register
  // ==========================================================================
  // The first-sample compare runs on the port side, which keeps the wide
  // subtraction out of the lane map.
  reg [NVU_SMPT_W-1:0] tgt_time_q;
  wire [NVU_SMPT_W-1:0] tgt_time = start_take ? sfd_acc_time : tgt_time_q;
  wire [NVU_CYC_W-1:0] tgt_diff = rfe_cyc - tgt_time[NVU_SMPT_W-1:NVU_LANE_W];
  wire tgt_exact = (tgt_diff == {NVU_CYC_W{1'b0}});

  reg s0_valid;
  reg [LN*SW-1:0] s0_i;
  reg [LN*SW-1:0] s0_q;
  reg s0_reach;
  reg s0_exact;
  reg [NVU_LANE_W-1:0] s0_first;
  reg s0_slip;
  reg s0_dir;
  reg [NVU_LANE_W-1:0] s0_lane;
  reg s0_freeze;
  reg s0_resume;
  reg s0_confirm;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s0_valid   <= 1'b0;
      s0_start   <= 1'b0;
      s0_slip    <= 1'b0;
      s0_dir     <= 1'b0;
      s0_lane    <= {NVU_LANE_W{1'b0}};
      s0_freeze  <= 1'b0;
      s0_resume  <= 1'b0;
      s0_confirm <= 1'b0;
      s0_cancel  <= 1'b0;
      s0_reach   <= 1'b0;
      s0_exact   <= 1'b0;
      s0_first   <= {NVU_LANE_W{1'b0}};
      tgt_time_q <= {NVU_SMPT_W{1'b0}};
    end else begin
      s0_valid   <= rfe_valid & ~seq_abort;
      s0_start   <= start_take;
      s0_slip    <= cfo_slip & rfe_valid & ~seq_abort;
      s0_dir     <= cfo_slip_dir;
      s0_lane    <= cfo_slip_lane;
      s0_freeze  <= sfd_acc_freeze & ~seq_abort;
      s0_resume  <= sfd_acc_resume & ~seq_abort;
      s0_confirm <= sfd_confirm & ~seq_abort;
      s0_cancel  <= sfd_cancel & ~seq_abort;
      s0_reach   <= ~tgt_diff[NVU_CYC_W-1];
      s0_exact   <= tgt_exact;
      s0_first   <= tgt_time[NVU_LANE_W-1:0];
      if (start_take) begin
        tgt_time_q <= sfd_acc_time;
      end
    end
  end

  // Sample lanes carry no reset
  always @(posedge clk) begin
    s0_i <= rfe_i;
    s0_q <= rfe_q;
  end

  // ==========================================================================
  // Mode
  // ==========================================================================
  wire [EW-1:0] sup_len = mode_long ? NVU_CIR_S_LONG : NVU_CIR_S_SHORT;
  wire [NVU_TAP_W-1:0] sym_len = mode_l4 ?
      (mode_long ? NVU_CIR_N_L4_LONG : NVU_CIR_N_L4_SHORT) :
      (mode_long ? NVU_CIR_N_L2_LONG : NVU_CIR_N_L2_SHORT);
  wire signed [PW-1:0] sup_pos = {{(PW - EW) {1'b0}}, sup_len};

  // ==========================================================================
  // Map state
  // ==========================================================================
  reg [EW-1:0] ent_q;
  reg signed [PW-1:0] pos_q;
  reg [NVU_TAP_W-1:0] bnd_q;
  reg acc_q;
  reg want_q;
  reg stop_q;
  reg [NVU_CIR_GAP_W-1:0] gap_q;
  reg dfr_v_q;
  reg dfr_dir_q;
  reg [NVU_LANE_W-1:0] dfr_lane_q;

  // ==========================================================================
  // First sample
  // ==========================================================================
  wire hit = s0_valid & (s0_start | st_arm) & s0_reach;
  wire [NVU_LANE_W-1:0] first_lane = s0_exact ? s0_first : {NVU_LANE_W{1'b0}};
  wire proc = s0_valid & (st_run | hit);

  wire [EW-1:0] cur_ent = !hit ? ent_q :
      (first_lane == 3'd0) ? {EW{1'b0}} : sup_len - {{(EW - NVU_LANE_W) {1'b0}}, first_lane};
  wire signed [PW-1:0] cur_pos = hit ? -$signed({{(PW - NVU_LANE_W) {1'b0}}, first_lane}) : pos_q;
  wire [NVU_TAP_W-1:0] cur_bnd = hit ? {{(NVU_TAP_W - NVU_LANE_W) {1'b0}}, first_lane} : bnd_q;
  wire cur_acc = hit ? 1'b0 : acc_q;
  wire [NVU_LANE_W-1:0] min_lane = hit ? first_lane : {NVU_LANE_W{1'b0}};

  assign map_hit = hit;

  // ==========================================================================
  // Freeze, resume and stop targets
  // ==========================================================================
  wire cur_want = s0_start | want_q;
  wire cur_stop = ~s0_start & stop_q;
  wire nxt_want = s0_freeze ? 1'b0 : (s0_resume ? 1'b1 : cur_want);
  wire nxt_stop = cur_stop | s0_confirm;
  wire sym_acc = nxt_want & ~nxt_stop;

  assign map_stop  = stop_q;
  assign map_quiet = stop_q & ~acc_q & (pos_q >= sup_pos);

  // ==========================================================================
  // Slip spacing
  // ==========================================================================
  // Spacing and deferral left over from the previous accumulation never
  // reach the cycle of a new start
  wire gap_ok = s0_start | gap_q[NVU_CIR_GAP_W-1];
  wire dfr_live = dfr_v_q & ~s0_start;
  wire slip_cmd = s0_slip & proc & ~(hit & (s0_lane <= first_lane));
  wire dfr_fire = dfr_live & gap_ok & proc;
  wire new_fire = slip_cmd & gap_ok & ~dfr_live;
  wire slip_now = dfr_fire | new_fire;
  wire slip_dir = dfr_fire ? dfr_dir_q : s0_dir;
  wire [NVU_LANE_W-1:0] slip_lane = dfr_fire ? dfr_lane_q : s0_lane;
  wire dfr_set = slip_cmd & ~gap_ok & ~dfr_live;
  wire slip_flag = slip_cmd & (dfr_live | ~gap_ok);

  wire rep = slip_now & (slip_dir == NVU_SLIP_REPEAT);
  wire skp = slip_now & (slip_dir == NVU_SLIP_SKIP);
  wire rep0 = rep & (slip_lane == 3'd0);

  // ==========================================================================
  // Lane map
  // ==========================================================================
  reg signed [OW-1:0] off[0:LN-1];
  reg signed [PW-1:0] lane_pos[0:LN-1];
  reg signed [PW-1:0] lane_sum;
  reg [EW-1:0] lane_ent[0:LN-1];
  reg [LN-1:0] lane_start;
  reg [LN-1:0] lane_acc;
  reg [LN-1:0] lane_first;
  reg [LN-1:0] lane_act;
  reg signed [VW-1:0] lane_vi[0:LN-1];
  reg signed [VW-1:0] lane_vq[0:LN-1];
  reg run_acc;
  reg signed [OW-1:0] off_prev;
  integer k;

  always @* begin
    off_prev = -5'sd1;
    run_acc  = cur_acc;
    for (k = 0; k < LN; k = k + 1) begin
      // Offset from the lane-0 entry
      off[k] = $signed(k[OW-1:0]);
      if (rep & (k[NVU_LANE_W-1:0] >= slip_lane)) begin
        off[k] = off[k] - 5'sd1;
      end
      if (skp & (k[NVU_LANE_W-1:0] >= slip_lane)) begin
        off[k] = off[k] + 5'sd1;
      end

      // Entry, wrapped into the superperiod
      lane_sum = $signed({2'b00, cur_ent}) + {{(PW - OW) {off[k][OW-1]}}, off[k]};
      if (lane_sum < 0) begin
        lane_sum = lane_sum + sup_pos;
      end else if (lane_sum >= sup_pos) begin
        lane_sum = lane_sum - sup_pos;
      end
      lane_ent[k] = lane_sum[EW-1:0];

      // Position and symbol start
      lane_pos[k] = cur_pos + {{(PW - OW) {off[k][OW-1]}}, off[k]};
      lane_start[k] = proc && (k[NVU_LANE_W-1:0] >= min_lane) &&
          ($signed({{(PW - OW) {off_prev[OW-1]}}, off_prev}) < $signed({3'b000, cur_bnd})) &&
          ($signed({3'b000, cur_bnd}) <= $signed({{(PW - OW) {off[k][OW-1]}}, off[k]}));
      if (lane_start[k]) begin
        run_acc = sym_acc;
      end
      lane_acc[k] = run_acc;
      lane_first[k] = (lane_pos[k] < sup_pos) & ~(rep0 & (k == 0));
      lane_act[k] = proc & (k[NVU_LANE_W-1:0] >= min_lane) & (lane_acc[k] | lane_first[k]);
      lane_vi[k] = lane_acc[k] ? {{(VW - SW) {s0_i[k*SW+SW-1]}}, s0_i[k*SW+:SW]} : {VW{1'b0}};
      lane_vq[k] = lane_acc[k] ? {{(VW - SW) {s0_q[k*SW+SW-1]}}, s0_q[k*SW+:SW]} : {VW{1'b0}};
      off_prev = off[k];
    end

    // Repeat inside the cycle adds the pair before the access
    for (k = 0; k < LN - 1; k = k + 1) begin
      if (rep && ({1'b0, slip_lane} == k[NVU_LANE_W:0] + 1'b1)) begin
        lane_vi[k] = lane_vi[k] + lane_vi[k+1];
        lane_vq[k] = lane_vq[k] + lane_vq[k+1];
        lane_act[k+1] = 1'b0;
      end
    end
  end

  // Skipped position and its entry
  wire signed [PW-1:0] skip_pos = cur_pos + {{(PW - NVU_LANE_W) {1'b0}}, slip_lane};
  wire [EW:0] skip_sum = {1'b0, cur_ent} + {{(EW + 1 - NVU_LANE_W) {1'b0}}, slip_lane};
  wire [EW-1:0] skip_ent = (skip_sum >= {1'b0, sup_len}) ? skip_sum[EW-1:0] - sup_len : skip_sum[EW-1:0];
  wire skip_clear = skp & (skip_pos < sup_pos);
  wire skip_mid = skp & (slip_lane != 3'd0);

  // Cycle advance
  wire signed [OW-1:0] adv = off[LN-1] + 5'sd1;
  wire [NVU_TAP_W-1:0] adv_tap = {{(NVU_TAP_W - OW) {1'b0}}, adv};
  wire [EW:0] ent_sum = {1'b0, cur_ent} + {{(EW + 1 - OW) {1'b0}}, adv};
  wire [EW-1:0] ent_nxt = (ent_sum >= {1'b0, sup_len}) ? ent_sum[EW-1:0] - sup_len : ent_sum[EW-1:0];
  wire signed [PW-1:0] pos_sum = cur_pos + {{(PW - OW) {1'b0}}, adv};
  wire signed [PW-1:0] pos_nxt = (pos_sum > sup_pos) ? sup_pos : pos_sum;
  wire [NVU_TAP_W-1:0] bnd_nxt = (cur_bnd >= adv_tap) ? cur_bnd - adv_tap : cur_bnd + sym_len - adv_tap;
  wire any_start = |lane_start;

  // ==========================================================================
  // State update
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_q      <= {EW{1'b0}};
      pos_q      <= {PW{1'b0}};
      bnd_q      <= {NVU_TAP_W{1'b0}};
      acc_q      <= 1'b0;
      want_q     <= 1'b0;
      stop_q     <= 1'b0;
      gap_q      <= {NVU_CIR_GAP_W{1'b0}};
      dfr_v_q    <= 1'b0;
      dfr_dir_q  <= 1'b0;
      dfr_lane_q <= {NVU_LANE_W{1'b0}};
      acc_count  <= {NVU_ACCCNT_W{1'b0}};
      skip_count <= {NVU_ACCCNT_W{1'b0}};
      slip_defer <= 1'b0;
    end else begin
      want_q     <= nxt_want;
      stop_q     <= nxt_stop;
      slip_defer <= slip_flag;

      // Entry map
      if (proc) begin
        ent_q <= ent_nxt;
        pos_q <= pos_nxt;
        bnd_q <= bnd_nxt;
        acc_q <= run_acc;
      end else if (s0_start) begin
        acc_q <= 1'b0;
      end

      // Slip spacing and deferral
      if (slip_now) begin
        gap_q <= {{(NVU_CIR_GAP_W - 1) {1'b0}}, 1'b1};
      end else if (s0_start) begin
        gap_q <= {1'b1, {(NVU_CIR_GAP_W - 1) {1'b0}}};
      end else if (!gap_ok) begin
        gap_q <= gap_q + 1'b1;
      end
      if (dfr_fire | kill | s0_start) begin
        dfr_v_q <= 1'b0;
      end else if (dfr_set) begin
        dfr_v_q    <= 1'b1;
        dfr_dir_q  <= s0_dir;
        dfr_lane_q <= s0_lane;
      end

      // Symbol counts
      if (s0_start) begin
        acc_count  <= {NVU_ACCCNT_W{1'b0}};
        skip_count <= {NVU_ACCCNT_W{1'b0}};
      end
      if (any_start & ~nxt_stop) begin
        if (sym_acc) begin
          if ((s0_start ? {NVU_ACCCNT_W{1'b0}} : acc_count) != NVU_CIR_CNT_MAX) begin
            acc_count <= (s0_start ? {NVU_ACCCNT_W{1'b0}} : acc_count) + 1'b1;
          end
        end else if ((s0_start ? {NVU_ACCCNT_W{1'b0}} : skip_count) != NVU_CIR_CNT_MAX) begin
          skip_count <= (s0_start ? {NVU_ACCCNT_W{1'b0}} : skip_count) + 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Lane operations
  // ==========================================================================
  integer m;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_act <= {LN{1'b0}};
      op_rep <= {LN{1'b0}};
      clr_v  <= 1'b0;
      park_v <= 1'b0;
    end else begin
      for (m = 0; m < LN; m = m + 1) begin
        op_act[m] <= lane_act[m] & ~kill & ~((m == LN - 1) & skip_mid);
        op_rep[m] <= lane_first[m];
      end
      clr_v  <= skip_clear & skip_mid & ~kill;
      park_v <= (skip_mid ? lane_act[LN-1] : skip_clear) & ~kill;
    end
  end

  always @(posedge clk) begin
    for (m = 0; m < LN; m = m + 1) begin
      op_ent[m*EW+:EW] <= lane_ent[m];
      op_vi[m*VW+:VW]  <= lane_vi[m];
      op_vq[m*VW+:VW]  <= lane_vq[m];
    end
    clr_ent  <= skip_ent;
    park_ent <= skip_mid ? lane_ent[LN-1] : skip_ent;
    park_vi  <= skip_mid ? lane_vi[LN-1] : {VW{1'b0}};
    park_vq  <= skip_mid ? lane_vq[LN-1] : {VW{1'b0}};
    park_rep <= skip_mid ? lane_first[LN-1] : 1'b1;
  end

endmodule
