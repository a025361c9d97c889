// ============================================================================
// nvu_sfd_win.v : SFD tracking window position and capture
// ============================================================================
module nvu_sfd_win (
    clk,
    rst_n,
    win_clear,
    win_arm,
    acc_live,
    acc_time,
    acc_ok,
    seek_go,
    seek_peak,
    win_halt,
    shift_go,
    shift_by,
    sym_len,
    acq_corr_i,
    acq_corr_q,
    acq_corr_valid,
    acq_corr_cyc,
    rfe_cyc,
    cfo_slip,
    cfo_slip_dir,
    cfo_slip_lane,
    slip_evt,
    slip_dir,
    slip_prev,
    slip_prev_time,
    slip_prev_dir,
    hold_valid,
    hold_time,
    hold_dir,
    next_start,
    next_skip,
    next_idx,
    win_track,
    win_gap,
    win_step,
    chunk_valid,
    chunk_idx,
    chunk_i,
    chunk_q,
    chunk_sym
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_sfd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LANE_BUS_W = NVU_LANES * NVU_CORR_W;
  localparam [NVU_CYC_W-1:0] SEEK_LEAD = NVU_SFD_SEEK_LEAD[NVU_CYC_W-1:0];

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;
  input wire win_clear;
  input wire win_arm;
  input wire acc_live;
  input wire [NVU_SMPT_W-1:0] acc_time;
  input wire acc_ok;
  input wire seek_go;
  input wire [NVU_SMPT_W-1:0] seek_peak;
  input wire win_halt;
  input wire shift_go;
  input signed [NVU_SFD_TAP_AW:0] shift_by;
  wire signed [NVU_SFD_TAP_AW:0] shift_by;
  input wire [NVU_SFD_N_W-1:0] sym_len;

  input wire [LANE_BUS_W-1:0] acq_corr_i;
  input wire [LANE_BUS_W-1:0] acq_corr_q;
  input wire acq_corr_valid;
  input wire [NVU_CYC_W-1:0] acq_corr_cyc;
  input wire [NVU_CYC_W-1:0] rfe_cyc;

  input wire cfo_slip;
  input wire cfo_slip_dir;
  input wire [NVU_LANE_W-1:0] cfo_slip_lane;

  output wire slip_evt;
  output wire slip_dir;
  output reg slip_prev;
  output reg [NVU_SMPT_W-1:0] slip_prev_time;
  output reg slip_prev_dir;
  output reg hold_valid;
  output reg [NVU_SMPT_W-1:0] hold_time;
  output reg hold_dir;

  output reg [NVU_SMPT_W-1:0] next_start;
  output reg next_skip;
  output reg [NVU_SFD_IDX_W-1:0] next_idx;
  output reg win_track;
  output wire win_gap;
  output wire win_step;

  output reg chunk_valid;
  output reg [NVU_SFD_CHUNK_AW-1:0] chunk_idx;
  output reg [LANE_BUS_W-1:0] chunk_i;
  output reg [LANE_BUS_W-1:0] chunk_q;
  output reg [NVU_SFD_IDX_W-1:0] chunk_sym;

  // ==========================================================================
  // Previous correlator cycle
  // ==========================================================================
  reg [LANE_BUS_W-1:0] prev_i_q;
  reg [LANE_BUS_W-1:0] prev_q_q;
  reg [NVU_CYC_W-1:0] prev_cyc_q;
  reg prev_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_i_q     <= {LANE_BUS_W{1'b0}};
      prev_q_q     <= {LANE_BUS_W{1'b0}};
      prev_cyc_q   <= {NVU_CYC_W{1'b0}};
      prev_valid_q <= 1'b0;
    end else begin
      prev_i_q     <= acq_corr_i;
      prev_q_q     <= acq_corr_q;
      prev_cyc_q   <= acq_corr_cyc;
      prev_valid_q <= acq_corr_valid;
    end
  end

  // ==========================================================================
  // First-window search
  // ==========================================================================
  reg seek_q;
  reg reseek_q;
  reg [NVU_SMPT_W-1:0] cand_q;

  wire [NVU_SMPT_W-1:0] shift_ext = {
    {(NVU_SMPT_W - NVU_SFD_TAP_AW - 1) {shift_by[NVU_SFD_TAP_AW]}}, shift_by
  };

  wire [NVU_SMPT_W-1:0] sym_len_ext = {{(NVU_SMPT_W - NVU_SFD_N_W) {1'b0}}, sym_len};
  wire [NVU_CYC_W-1:0] cand_lead = cand_q[NVU_SMPT_W-1:NVU_LANE_W] - acq_corr_cyc;
  wire cand_ok = ~cand_lead[NVU_CYC_W-1] && (cand_lead >= SEEK_LEAD);
  wire seek_done = seek_q & acq_corr_valid & cand_ok;

  // A re-centre searches from the next window of the old grid moved by the
  // template peak offset, and keeps the symbol index running.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seek_q   <= 1'b0;
      reseek_q <= 1'b0;
      cand_q   <= {NVU_SMPT_W{1'b0}};
    end else if (win_clear) begin
      seek_q   <= 1'b0;
      reseek_q <= 1'b0;
    end else if (seek_go) begin
      seek_q   <= 1'b1;
      reseek_q <= 1'b0;
      cand_q   <= seek_peak - NVU_SFD_PRE + sym_len_ext;
    end else if (shift_go) begin
      seek_q   <= 1'b1;
      reseek_q <= 1'b1;
      cand_q   <= next_start + shift_ext;
    end else if (seek_done) begin
      seek_q   <= 1'b0;
      reseek_q <= 1'b0;
    end else if (seek_q) begin
      cand_q <= cand_q + sym_len_ext;
    end
  end

  // ==========================================================================
  // Slips
  // ==========================================================================
  // A slip is stamped with the rfe stream position and held until the first
  // window whose tap 16 lies at or after it. From the cycle that decides the
  // CIR start on, a slip at or before its first sample is dropped, because
  // nvu_cir ignores it and the RMARKER must stay on the CIR tap grid.
  wire [NVU_SMPT_W-1:0] slip_time = {rfe_cyc, cfo_slip_lane};
  wire [NVU_SMPT_W-1:0] void_lead = acc_time - slip_time;
  wire slip_void = (acc_live & ~void_lead[NVU_SMPT_W-1]) | acc_ok;

  assign slip_evt = cfo_slip & acq_corr_valid & win_arm & ~win_clear & ~slip_void;
  assign slip_dir = cfo_slip_dir;

  // Registered copy for the wide adders downstream
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slip_prev      <= 1'b0;
      slip_prev_time <= {NVU_SMPT_W{1'b0}};
      slip_prev_dir  <= 1'b0;
    end else begin
      slip_prev      <= slip_evt;
      slip_prev_time <= slip_time;
      slip_prev_dir  <= slip_dir;
    end
  end

  wire [NVU_SMPT_W-1:0] hold_lead = next_start + NVU_SFD_PRE - hold_time;

  // ==========================================================================
  // Window position
  // ==========================================================================
  reg busy_q;
  reg [NVU_SFD_CHUNK_AW-1:0] cidx_q;
  reg [NVU_LANE_W-1:0] ofs_q;

  wire start0 = win_track & ~busy_q & acq_corr_valid & prev_valid_q &
                (prev_cyc_q == next_start[NVU_SMPT_W-1:NVU_LANE_W]);
  wire hold_hit = hold_valid & win_track & ~start0 & ~hold_lead[NVU_SMPT_W-1];
  wire take = start0 | (busy_q & acq_corr_valid);

  assign win_gap  = win_track & ~acq_corr_valid;
  assign win_step = start0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_track  <= 1'b0;
      next_start <= {NVU_SMPT_W{1'b0}};
      next_skip  <= 1'b0;
      next_idx   <= {NVU_SFD_IDX_W{1'b0}};
      hold_valid <= 1'b0;
      hold_time  <= {NVU_SMPT_W{1'b0}};
      hold_dir   <= 1'b0;
      busy_q     <= 1'b0;
      cidx_q     <= {NVU_SFD_CHUNK_AW{1'b0}};
      ofs_q      <= {NVU_LANE_W{1'b0}};
    end else if (win_clear) begin
      win_track  <= 1'b0;
      next_skip  <= 1'b0;
      hold_valid <= 1'b0;
      busy_q     <= 1'b0;
    end else begin
      // Position
      if (seek_done) begin
        win_track  <= 1'b1;
        next_start <= cand_q;
        next_skip  <= 1'b0;
        if (!reseek_q) next_idx <= {NVU_SFD_IDX_W{1'b0}};
      end else if (start0) begin
        next_start <= next_start + sym_len_ext;
        next_skip  <= 1'b0;
        next_idx   <= next_idx + 1'b1;
      end else if (hold_hit) begin
        next_start <= (hold_dir == NVU_SLIP_SKIP) ? next_start - 1'b1 : next_start + 1'b1;
        next_skip  <= (hold_dir == NVU_SLIP_SKIP) & (hold_lead == {NVU_SMPT_W{1'b0}});
      end

      // Held slip
      if (slip_evt) begin
        hold_valid <= 1'b1;
        hold_time  <= slip_time;
        hold_dir   <= slip_dir;
      end else if (hold_hit) begin
        hold_valid <= 1'b0;
      end

      // Chunk sequence
      if (start0 && !win_halt) begin
        busy_q <= 1'b1;
        cidx_q <= 2'd1;
        ofs_q  <= next_start[NVU_LANE_W-1:0];
      end else if (busy_q) begin
        cidx_q <= cidx_q + 1'b1;
        if (cidx_q == 2'd3 || !acq_corr_valid || win_halt) busy_q <= 1'b0;
      end

      // Re-centre, the window in capture is dropped
      if (win_halt) win_track <= 1'b0;
    end
  end

  // ==========================================================================
  // Aligned chunk, taps 8c to 8c+7
  // ==========================================================================
  wire [NVU_LANE_W-1:0] ofs = busy_q ? ofs_q : next_start[NVU_LANE_W-1:0];
  wire [2*LANE_BUS_W-1:0] pair_i = {acq_corr_i, prev_i_q};
  wire [2*LANE_BUS_W-1:0] pair_q = {acq_corr_q, prev_q_q};
  reg [LANE_BUS_W-1:0] align_i;
  reg [LANE_BUS_W-1:0] align_q;
  integer k;
  reg [NVU_LANE_W:0] lane;

  always @(*) begin
    for (k = 0; k < NVU_LANES; k = k + 1) begin
      lane = {1'b0, ofs} + k[NVU_LANE_W:0];
      align_i[k*NVU_CORR_W+:NVU_CORR_W] = pair_i[lane*NVU_CORR_W+:NVU_CORR_W];
      align_q[k*NVU_CORR_W+:NVU_CORR_W] = pair_q[lane*NVU_CORR_W+:NVU_CORR_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chunk_valid <= 1'b0;
      chunk_idx   <= {NVU_SFD_CHUNK_AW{1'b0}};
      chunk_i     <= {LANE_BUS_W{1'b0}};
      chunk_q     <= {LANE_BUS_W{1'b0}};
      chunk_sym   <= {NVU_SFD_IDX_W{1'b0}};
    end else begin
      chunk_valid <= take & ~win_clear & ~win_halt;
      if (take) begin
        chunk_idx <= start0 ? 2'd0 : cidx_q;
        chunk_i   <= align_i;
        chunk_q   <= align_q;
      end
      if (start0) chunk_sym <= next_idx;
    end
  end

endmodule
