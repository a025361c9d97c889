// ============================================================================
// nvu_sts_track.v : STS sample positions, pulse window and sequencing
// ============================================================================
module nvu_sts_track (
    clk,
    rst_n,
    trk_stop,
    trk_p4,
    trk_segs,
    trk_offset,
    sfd_confirm,
    sfd_rmarker,
    sfd_rmarker_skip,
    in_valid,
    in_cyc,
    in_slip,
    in_slip_dir,
    in_slip_lane,
    ks_bits,
    ks_take,
    rt_enter,
    rt_repeat,
    rt_skip,
    rt_lane,
    mid_en,
    acc_clear,
    acc_en,
    acc_phase,
    acc_win,
    part_report,
    part_clear,
    out_valid,
    out_tap,
    out_done,
    trk_busy,
    trk_first_pos
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_sts_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire trk_stop;
  input wire trk_p4;
  input wire [NVU_STSSEG_W-1:0] trk_segs;
  input wire [7:0] trk_offset;
  input wire sfd_confirm;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [NVU_TIME_W-1:0] sfd_rmarker;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire sfd_rmarker_skip;
  input wire in_valid;
  input wire [NVU_CYC_W-1:0] in_cyc;
  input wire in_slip;
  input wire in_slip_dir;
  input wire [NVU_LANE_W-1:0] in_slip_lane;
  input wire [2:0] ks_bits;
  output wire [1:0] ks_take;
  output wire rt_enter;
  output wire rt_repeat;
  output wire rt_skip;
  output wire [NVU_LANE_W-1:0] rt_lane;
  output wire mid_en;
  output reg acc_clear;
  output reg acc_en;
  output reg [2:0] acc_phase;
  output reg [2*NVU_STS_WIN-1:0] acc_win;
  output reg part_report;
  output reg part_clear;
  output reg out_valid;
  output reg [NVU_STS_TAP_W-1:0] out_tap;
  output reg out_done;
  output wire trk_busy;
  output reg signed [NVU_STS_POS_W-1:0] trk_first_pos;

  // ==========================================================================
  // Mode constants
  // ==========================================================================
  parameter integer STS_TAPS = NVU_STS_TAPS;

  localparam integer PW = NVU_STS_POS_W;
  localparam integer LAST_P8_POS = NVU_STS_ACTIVE - 8 + STS_TAPS - 1;
  localparam integer LAST_P4_POS = NVU_STS_ACTIVE - 4 + STS_TAPS - 1;
  localparam integer LAST_TAP_INT = STS_TAPS - 1;
  localparam [NVU_STS_TAP_W-1:0] LAST_TAP = LAST_TAP_INT[NVU_STS_TAP_W-1:0];
  localparam signed [PW-1:0] SEG_LEN = NVU_STS_SEG_LEN[PW-1:0];
  localparam signed [PW-1:0] SEG_SWITCH = NVU_STS_SEG_SWITCH[PW-1:0];
  localparam signed [PW-1:0] GAP = NVU_STS_GAP[PW-1:0];
  localparam signed [PW-1:0] LAST_P8 = LAST_P8_POS[PW-1:0];
  localparam signed [PW-1:0] LAST_P4 = LAST_P4_POS[PW-1:0];
  localparam signed [PW-1:0] PULSES_P8 = NVU_STS_PULSES_P8[PW-1:0];
  localparam signed [PW-1:0] PULSES_P4 = NVU_STS_PULSES_P4[PW-1:0];
  localparam signed [PW-1:0] PART_LAST = NVU_STS_PART_LAST[PW-1:0];

  reg [NVU_STS_SEG_CNT_W-1:0] last_seg;

  always @(*) begin
    case (trk_segs)
      NVU_STS_TWO:  last_seg = 3'd1;
      NVU_STS_FOUR: last_seg = 3'd3;
      default:      last_seg = 3'd0;
    endcase
  end

  wire signed [PW-1:0] pulses = trk_p4 ? PULSES_P4 : PULSES_P8;
  wire signed [PW-1:0] last_pos = trk_p4 ? LAST_P4 : LAST_P8;
  wire signed [PW-1:0] offset_ext = {{(PW - 8) {trk_offset[7]}}, trk_offset};
  wire signed [PW-1:0] window_lead = GAP + offset_ext;

  // ==========================================================================
  // Sequencing
  // ==========================================================================
  reg [NVU_STS_ST_W-1:0] state_q;
  reg [1:0] wait_q;
  reg [NVU_SMPT_W-1:0] marker_q;
  reg signed [PW-1:0] bound_lead_q;
  reg first_q;
  reg drain_q;
  reg [NVU_STS_SEG_CNT_W-1:0] seg_q;
  reg signed [PW-1:0] pos_next_q;
  reg signed [PW-1:0] rel_next_q;
  reg switched_q;

  wire tracking = (state_q == NVU_STS_ST_TRACK);
  wire advance = tracking & in_valid & ~first_q;

  // Marker plus the window lead, as a sample time
  wire [NVU_SMPT_W-1:0] lead_ext = {{(NVU_SMPT_W - PW) {window_lead[PW-1]}}, window_lead};
  wire [NVU_SMPT_W-1:0] cyc_smp = {in_cyc, {NVU_LANE_W{1'b0}}};
  // The high bits only wrap, the checker bounds the difference
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NVU_SMPT_W-1:0] first_diff = cyc_smp - marker_q;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [PW-1:0] first_pos = first_diff[PW-1:0] + 8;

  // ==========================================================================
  // Input stage, slip and cycle base
  // ==========================================================================
  // A slip counts only after the slip boundary B = RMARKER + sfd_rmarker_skip, because nvu_sfd
  // has folded every slip up to B into sfd_rmarker. rel_next_q is pos_next_q referred to B and
  // matters in segment 0 only.
  wire signed [PW-1:0] lane_ext = {{(PW - NVU_LANE_W) {1'b0}}, in_slip_lane};
  wire signed [PW-1:0] slip_pos = rel_next_q + lane_ext;
  wire slip_take = advance & in_slip & ((seg_q != 3'd0) | (slip_pos > 0));
  wire slip_lane0 = (in_slip_lane == {NVU_LANE_W{1'b0}});
  wire slip_skip = (in_slip_dir == NVU_SLIP_SKIP);

  // Both neighbours of the base are formed ahead of the slip decision
  wire signed [PW-1:0] pos_down = pos_next_q - 1;
  wire signed [PW-1:0] pos_up = pos_next_q + 1;
  wire signed [PW-1:0] pos_step7 = pos_next_q + 7;
  wire signed [PW-1:0] pos_step8 = pos_next_q + 8;
  wire signed [PW-1:0] pos_step9 = pos_next_q + 9;

  wire signed [PW-1:0] pos_cyc = (slip_take && slip_lane0) ? (slip_skip ? pos_up : pos_down) :
      pos_next_q;
  wire signed [PW-1:0] pos_after = !slip_take ? pos_step8 : slip_skip ? pos_step9 : pos_step7;
  wire signed [PW-1:0] rel_step = !slip_take ? 8 : slip_skip ? 9 : 7;
  wire seg_switch = (pos_after >= SEG_SWITCH) & (seg_q != last_seg);
  wire seg_end = (pos_after > last_pos) & (seg_q == last_seg);

  assign rt_enter  = advance;
  assign rt_repeat = slip_take & ~slip_lane0 & ~slip_skip;
  assign rt_skip   = slip_take & ~slip_lane0 & slip_skip;
  assign rt_lane   = in_slip_lane;

  // Handed to the window stage
  reg mid_en_q;
  reg mid_fresh_q;
  reg mid_switch_q;
  reg signed [PW-1:0] mid_pos_q;

  assign mid_en = mid_en_q;

  // ==========================================================================
  // Window stage
  // ==========================================================================
  // Entry 0 holds pulse J + 2 of the cycle base J = floor(pos / P). Pulses enter at the top
  // and take their keystream bits in order.
  reg signed [PW-1:0] jidx_q;
  reg [PW-NVU_STS_PART_LEN_W-1:0] block_q;

  wire signed [PW-1:0] jidx_mid = trk_p4 ? (mid_pos_q >>> 2) : (mid_pos_q >>> 3);
  wire [1:0] shift = jidx_mid[1:0] - jidx_q[1:0];
  wire signed [PW-1:0] enter_j0 = jidx_q + 3;
  wire signed [PW-1:0] enter_j1 = jidx_q + 4;
  wire signed [PW-1:0] enter_j2 = jidx_q + 5;

  wire [2:0] enter_live;
  reg [1:0] lead_dead;

  assign enter_live[0] = (shift != 2'd0) & (enter_j0 >= 0) & (enter_j0 < pulses);
  assign enter_live[1] = (shift >= 2'd2) & (enter_j1 >= 0) & (enter_j1 < pulses);
  assign enter_live[2] = (shift == 2'd3) & (enter_j2 >= 0) & (enter_j2 < pulses);

  always @(*) begin
    if (enter_j0 >= 0) lead_dead = 2'd0;
    else if (enter_j1 >= 0) lead_dead = 2'd1;
    else if (enter_j2 >= 0) lead_dead = 2'd2;
    else lead_dead = 2'd3;
  end

  // The cycle after a segment change starts from an empty window and takes nothing
  wire take_en = mid_en_q & ~mid_fresh_q;
  assign ks_take = take_en ? ({1'b0, enter_live[0]} + {1'b0, enter_live[1]} +
                              {1'b0, enter_live[2]}) : 2'd0;

  // New entries, pulse enter_j0 + k with bit k - lead_dead
  wire [2:0] enter_bit;

  assign enter_bit[0] = ks_bits[0];
  assign enter_bit[1] = (lead_dead == 2'd1) ? ks_bits[0] : ks_bits[1];
  assign enter_bit[2] = (lead_dead == 2'd2) ? ks_bits[0] : (lead_dead == 2'd1) ? ks_bits[1] :
                        ks_bits[2];

  wire [5:0] enter_weight;

  genvar entry;
  generate
    for (entry = 0; entry < 3; entry = entry + 1) begin : g_enter
      assign enter_weight[2*entry+:2] = enter_live[entry] ? {enter_bit[entry], 1'b1} :
          NVU_TERN_ZERO;
    end
  endgenerate

  reg [2*NVU_STS_WIN-1:0] win_next;

  always @(*) begin
    case (shift)
      2'd0: win_next = acc_win;
      2'd1: win_next = {acc_win[2*NVU_STS_WIN-3:0], enter_weight[1:0]};
      2'd2: win_next = {acc_win[2*NVU_STS_WIN-5:0], enter_weight[1:0], enter_weight[3:2]};
      default:
      win_next = {
        acc_win[2*NVU_STS_WIN-7:0], enter_weight[1:0], enter_weight[3:2], enter_weight[5:4]
      };
    endcase
  end

  // Partial sum boundaries
  wire signed [PW-1:0] block_mid = mid_pos_q >>> NVU_STS_PART_LEN_W;
  wire block_cross = (mid_pos_q[PW-1:NVU_STS_PART_LEN_W] != block_q) & (block_mid >= 1) &
                     (block_mid <= PART_LAST);

  // ==========================================================================
  // State
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= NVU_STS_ST_IDLE;
      wait_q        <= 2'd0;
      marker_q      <= {NVU_SMPT_W{1'b0}};
      bound_lead_q  <= {PW{1'b0}};
      first_q       <= 1'b0;
      drain_q       <= 1'b0;
      seg_q         <= {NVU_STS_SEG_CNT_W{1'b0}};
      pos_next_q    <= {PW{1'b0}};
      rel_next_q    <= {PW{1'b0}};
      switched_q    <= 1'b0;
      mid_en_q      <= 1'b0;
      mid_fresh_q   <= 1'b0;
      mid_switch_q  <= 1'b0;
      mid_pos_q     <= {PW{1'b0}};
      jidx_q        <= {PW{1'b0}};
      block_q       <= {(PW - NVU_STS_PART_LEN_W) {1'b0}};
      acc_clear     <= 1'b0;
      acc_en        <= 1'b0;
      acc_phase     <= 3'd0;
      acc_win       <= {(2 * NVU_STS_WIN) {1'b0}};
      part_report   <= 1'b0;
      part_clear    <= 1'b0;
      out_valid     <= 1'b0;
      out_tap       <= {NVU_STS_TAP_W{1'b0}};
      out_done      <= 1'b0;
      trk_first_pos <= {PW{1'b0}};
    end else begin
      acc_clear   <= 1'b0;
      acc_en      <= 1'b0;
      part_report <= 1'b0;
      part_clear  <= 1'b0;
      out_done    <= 1'b0;
      mid_en_q    <= 1'b0;

      // Window stage
      if (mid_en_q) begin
        jidx_q      <= jidx_mid;
        block_q     <= mid_pos_q[PW-1:NVU_STS_PART_LEN_W];
        acc_en      <= 1'b1;
        acc_phase   <= mid_pos_q[2:0];
        acc_win     <= mid_fresh_q ? {(2 * NVU_STS_WIN) {1'b0}} : win_next;
        part_report <= block_cross;
        part_clear  <= mid_switch_q;
      end

      if (trk_stop) begin
        state_q   <= NVU_STS_ST_IDLE;
        out_valid <= 1'b0;
        mid_en_q  <= 1'b0;
        acc_en    <= 1'b0;
      end else begin
        case (state_q)
          NVU_STS_ST_IDLE: begin
            if (sfd_confirm && trk_segs != NVU_STS_NONE) begin
              state_q <= NVU_STS_ST_WAIT;
              wait_q  <= 2'd0;
            end
          end

          // RMARKER settles, then the window lead is folded in
          NVU_STS_ST_WAIT: begin
            wait_q <= wait_q + 1'b1;
            if (wait_q < NVU_STS_RM_WAIT[1:0]) begin
              marker_q     <= sfd_rmarker[NVU_TIME_W-1:NVU_SUB_W];
              bound_lead_q <= window_lead - {{(PW - 1) {1'b0}}, sfd_rmarker_skip};
            end else begin
              marker_q <= marker_q + lead_ext;
              state_q  <= NVU_STS_ST_TRACK;
              first_q  <= 1'b1;
            end
          end

          NVU_STS_ST_TRACK: begin
            if (first_q) begin
              if (in_valid) begin
                first_q       <= 1'b0;
                seg_q         <= {NVU_STS_SEG_CNT_W{1'b0}};
                pos_next_q    <= first_pos;
                rel_next_q    <= first_pos + bound_lead_q;
                trk_first_pos <= first_pos;
                jidx_q        <= trk_p4 ? (first_pos >>> 2) : (first_pos >>> 3);
                block_q       <= first_pos[PW-1:NVU_STS_PART_LEN_W];
                acc_win       <= {(2 * NVU_STS_WIN) {1'b0}};
                switched_q    <= 1'b0;
                acc_clear     <= 1'b1;
                part_clear    <= 1'b1;
              end
            end else if (in_valid) begin
              mid_en_q     <= 1'b1;
              mid_pos_q    <= pos_cyc;
              mid_fresh_q  <= switched_q;
              mid_switch_q <= seg_switch;
              switched_q   <= seg_switch;
              rel_next_q   <= rel_next_q + rel_step;
              if (seg_switch) begin
                pos_next_q <= pos_after - SEG_LEN;
                seg_q      <= seg_q + 1'b1;
              end else begin
                pos_next_q <= pos_after;
              end
              if (seg_end) begin
                state_q <= NVU_STS_ST_DRAIN;
                drain_q <= 1'b0;
              end
            end
          end

          // Window and accumulate stages empty
          NVU_STS_ST_DRAIN: begin
            drain_q <= 1'b1;
            if (drain_q) begin
              state_q   <= NVU_STS_ST_STREAM;
              out_valid <= 1'b1;
              out_tap   <= {NVU_STS_TAP_W{1'b0}};
            end
          end

          NVU_STS_ST_STREAM: begin
            if (out_tap == LAST_TAP) begin
              state_q   <= NVU_STS_ST_IDLE;
              out_valid <= 1'b0;
              out_done  <= 1'b1;
            end else begin
              out_tap <= out_tap + 1'b1;
            end
          end

          default: state_q <= NVU_STS_ST_IDLE;
        endcase
      end
    end
  end

  assign trk_busy = (state_q != NVU_STS_ST_IDLE);

endmodule
