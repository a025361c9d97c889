// ============================================================================
// nvu_sfd_rec.v : CIR command timing, symbol replay and count
// ============================================================================
module nvu_sfd_rec (
    clk,
    rst_n,
    rec_clear,
    rec_start,
    rfe_dly_cyc,
    sym_len,
    sfd_long,
    sfd_tbl,
    acc_sym,
    cmd_freeze,
    cmd_resume,
    cmd_sym,
    commit_sym,
    sfd_acc_start,
    sfd_acc_time,
    sfd_confirm,
    sfd_cancel,
    slip_evt,
    slip_dir,
    sfd_acc_freeze,
    sfd_acc_resume,
    cir_begin,
    cir_entered,
    cir_sym,
    cir_acc_on,
    cmd_level,
    sfd_acc_count,
    sfd_acc_neg,
    sfd_acc_zero,
    sfd_acc_wt
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_rfe_defs.vh"
  `include "nvu_sfd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer WAIT_BACK = NVU_RFE_DLY_CYC - 1;
  localparam [NVU_RFE_DLY_CNT_W-1:0] SLIP_WAIT = WAIT_BACK[NVU_RFE_DLY_CNT_W-1:0];
  localparam [NVU_ACCCNT_W-1:0] CNT_MAX = {NVU_ACCCNT_W{1'b1}};

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;
  input wire rec_clear;
  input wire rec_start;
  input wire [NVU_CYC_W-1:0] rfe_dly_cyc;
  input wire [NVU_SFD_N_W-1:0] sym_len;
  input wire sfd_long;
  input wire [NVU_SFD_TBL_W-1:0] sfd_tbl;
  input wire [NVU_SFD_IDX_W-1:0] acc_sym;

  input wire cmd_freeze;
  input wire cmd_resume;
  input wire [NVU_SFD_IDX_W-1:0] cmd_sym;
  input wire [NVU_SFD_IDX_W-1:0] commit_sym;

  input wire sfd_acc_start;
  input wire [NVU_SMPT_W-1:0] sfd_acc_time;
  input wire sfd_confirm;
  input wire sfd_cancel;
  input wire slip_evt;
  input wire slip_dir;

  output reg sfd_acc_freeze;
  output reg sfd_acc_resume;
  output wire cir_begin;
  output wire cir_entered;
  output wire [NVU_SFD_IDX_W-1:0] cir_sym;
  output reg cir_acc_on;
  output reg [NVU_SFD_CMD_AW:0] cmd_level;
  output reg [NVU_ACCCNT_W-1:0] sfd_acc_count;
  output reg [NVU_SFD_MAX-1:0] sfd_acc_neg;
  output reg [NVU_SFD_MAX-1:0] sfd_acc_zero;
  output reg sfd_acc_wt;

  integer k;

  // Balanced population count
  function automatic [4:0] ones16;
    input [15:0] bits;
    reg [15:0] pairs;
    reg [11:0] quads;
    reg [7:0] octs;
    integer i;
    begin
      for (i = 0; i < 8; i = i + 1) pairs[2*i+:2] = {1'b0, bits[2*i]} + {1'b0, bits[2*i+1]};
      for (i = 0; i < 4; i = i + 1) quads[3*i+:3] = {1'b0, pairs[4*i+:2]} + {1'b0, pairs[4*i+2+:2]};
      for (i = 0; i < 2; i = i + 1) octs[4*i+:4] = {1'b0, quads[6*i+:3]} + {1'b0, quads[6*i+3+:3]};
      ones16 = {1'b0, octs[3:0]} + {1'b0, octs[7:4]};
    end
  endfunction

  // ==========================================================================
  // Slips in delayed time
  // ==========================================================================
  // nvu_cir takes its slips with the delayed stream. Slips are at least 256
  // cycles apart, longer than the delay, so one slot is enough.
  reg run_q;
  reg wait_v_q;
  reg wait_dir_q;
  reg [NVU_RFE_DLY_CNT_W-1:0] wait_cnt_q;

  wire slip_dly = wait_v_q & (wait_cnt_q == {NVU_RFE_DLY_CNT_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_v_q   <= 1'b0;
      wait_dir_q <= 1'b0;
      wait_cnt_q <= {NVU_RFE_DLY_CNT_W{1'b0}};
    end else if (rec_clear) begin
      wait_v_q <= 1'b0;
    end else if (slip_evt && (run_q || sfd_acc_start)) begin
      wait_v_q   <= 1'b1;
      wait_dir_q <= slip_dir;
      wait_cnt_q <= SLIP_WAIT;
    end else if (slip_dly) begin
      wait_v_q <= 1'b0;
    end else if (wait_v_q) begin
      wait_cnt_q <= wait_cnt_q - 1'b1;
    end
  end

  // ==========================================================================
  // CIR symbol grid in delayed time
  // ==========================================================================
  reg target_q;
  reg [NVU_SMPT_W-1:0] sym_next_q;
  reg [NVU_SFD_IDX_W-1:0] next_sym_q;

  wire [NVU_SMPT_W-1:0] sym_len_ext = {{(NVU_SMPT_W - NVU_SFD_N_W) {1'b0}}, sym_len};
  wire [NVU_CYC_W-1:0] sym_lag = rfe_dly_cyc - sym_next_q[NVU_SMPT_W-1:NVU_LANE_W];
  wire sym_begin = run_q & ~sym_lag[NVU_CYC_W-1];
  wire target_now = sfd_acc_freeze ? 1'b0 : sfd_acc_resume ? 1'b1 : target_q;
  wire stop = sfd_confirm | sfd_cancel;
  wire [NVU_SMPT_W-1:0] slip_ext = ~slip_dly ? {NVU_SMPT_W{1'b0}} :
                                   (wait_dir_q == NVU_SLIP_SKIP) ? {NVU_SMPT_W{1'b1}} :
                                   {{(NVU_SMPT_W - 1) {1'b0}}, 1'b1};

  assign cir_begin   = sym_begin & ~rec_clear;
  assign cir_entered = cir_begin & target_now & ~stop;
  assign cir_sym     = next_sym_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q      <= 1'b0;
      target_q   <= 1'b0;
      sym_next_q <= {NVU_SMPT_W{1'b0}};
      next_sym_q <= {NVU_SFD_IDX_W{1'b0}};
    end else if (rec_clear) begin
      run_q    <= 1'b0;
      target_q <= 1'b0;
    end else if (sfd_acc_start) begin
      run_q      <= 1'b1;
      target_q   <= 1'b1;
      sym_next_q <= sfd_acc_time;
      next_sym_q <= acc_sym;
    end else if (run_q) begin
      target_q <= target_now;
      if (stop) run_q <= 1'b0;
      if (sym_begin) begin
        sym_next_q <= sym_next_q + sym_len_ext + slip_ext;
        next_sym_q <= next_sym_q + 1'b1;
      end else begin
        sym_next_q <= sym_next_q + slip_ext;
      end
    end
  end

  // Accumulate state of the delayed cycle just passed
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cir_acc_on <= 1'b0;
    end else if (rec_clear || !run_q || stop) begin
      cir_acc_on <= 1'b0;
    end else if (cir_begin) begin
      cir_acc_on <= cir_entered;
    end
  end

  // ==========================================================================
  // Freeze and resume queue
  // ==========================================================================
  // A command decided for window symbol u is held until CIR symbol u has
  // started in the delayed stream, so that it acts exactly from symbol u+1.
  reg [NVU_SFD_CMD_DEPTH-1:0] q_freeze;
  reg [NVU_SFD_IDX_W-1:0] q_sym[0:NVU_SFD_CMD_DEPTH-1];
  reg [NVU_SFD_CMD_AW-1:0] q_wr;
  reg [NVU_SFD_CMD_AW-1:0] q_rd;

  wire [NVU_SFD_IDX_W-1:0] head_lead = next_sym_q - q_sym[q_rd];
  wire head_ready = (cmd_level != 0) & ~head_lead[NVU_SFD_IDX_W-1] & (head_lead != 0);
  wire q_push = cmd_freeze | cmd_resume;
  wire q_flush = rec_clear | sfd_acc_start | stop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_freeze       <= {NVU_SFD_CMD_DEPTH{1'b0}};
      q_wr           <= {NVU_SFD_CMD_AW{1'b0}};
      q_rd           <= {NVU_SFD_CMD_AW{1'b0}};
      cmd_level      <= {(NVU_SFD_CMD_AW + 1) {1'b0}};
      sfd_acc_freeze <= 1'b0;
      sfd_acc_resume <= 1'b0;
      for (k = 0; k < NVU_SFD_CMD_DEPTH; k = k + 1) q_sym[k] <= {NVU_SFD_IDX_W{1'b0}};
    end else if (q_flush) begin
      q_wr           <= {NVU_SFD_CMD_AW{1'b0}};
      q_rd           <= {NVU_SFD_CMD_AW{1'b0}};
      cmd_level      <= {(NVU_SFD_CMD_AW + 1) {1'b0}};
      sfd_acc_freeze <= 1'b0;
      sfd_acc_resume <= 1'b0;
    end else begin
      sfd_acc_freeze <= head_ready & q_freeze[q_rd];
      sfd_acc_resume <= head_ready & ~q_freeze[q_rd];
      if (q_push) begin
        q_freeze[q_wr] <= cmd_freeze;
        q_sym[q_wr]    <= cmd_sym;
        q_wr           <= q_wr + 1'b1;
      end
      if (head_ready) q_rd <= q_rd + 1'b1;
      case ({
        q_push, head_ready
      })
        2'b10:   cmd_level <= cmd_level + 1'b1;
        2'b01:   cmd_level <= cmd_level - 1'b1;
        default: cmd_level <= cmd_level;
      endcase
    end
  end

  // ==========================================================================
  // Entered symbols
  // ==========================================================================
  reg [ NVU_SFD_MAX-1:0] ent_hist;
  reg [NVU_ACCCNT_W-1:0] ent_cnt;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_hist <= {NVU_SFD_MAX{1'b0}};
      ent_cnt  <= {NVU_ACCCNT_W{1'b0}};
    end else if (rec_start || sfd_acc_start) begin
      ent_hist <= {NVU_SFD_MAX{1'b0}};
      ent_cnt  <= {NVU_ACCCNT_W{1'b0}};
    end else if (cir_begin) begin
      ent_hist <= {ent_hist[NVU_SFD_MAX-2:0], cir_entered};
      if (cir_entered && ent_cnt != CNT_MAX) ent_cnt <= ent_cnt + 1'b1;
    end
  end

  // ==========================================================================
  // Coherent count, three stages after the confirm
  // ==========================================================================
  // SFD symbol j is window symbol commit_sym - (S-2) + j. The history holds the
  // symbols that have started, newest in bit 0, so symbol j sits at bit rel-1-j
  // with rel the number of started symbols from SFD symbol 0 on. Symbols that
  // have not started at the confirm never enter.
  localparam [NVU_SFD_IDX_W-1:0] COMMIT_SHORT = 6;
  localparam [NVU_SFD_IDX_W-1:0] COMMIT_LONG = 14;
  localparam [NVU_SFD_IDX_W-1:0] REL_MAX = 32;

  reg snap_v_q;
  reg [NVU_SFD_MAX-1:0] snap_hist_q;
  reg [NVU_SFD_IDX_W-1:0] snap_rel_q;
  reg [NVU_ACCCNT_W-1:0] snap_cnt_q;
  reg sum_v_q;
  reg [4:0] neg_sum_q;
  reg [4:0] zero_sum_q;
  reg [NVU_ACCCNT_W-1:0] sum_cnt_q;

  wire [NVU_SFD_IDX_W-1:0] commit_back = sfd_long ? COMMIT_LONG : COMMIT_SHORT;
  wire [5:0] rel = snap_rel_q[NVU_SFD_IDX_W-1] ? 6'd0 :
                   (snap_rel_q > REL_MAX) ? 6'd32 : snap_rel_q[5:0];
  wire [5:0] shift = 6'd32 - rel;
  reg [NVU_SFD_MAX-1:0] hist_rev;
  // Only the low word of the shift is read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [3*NVU_SFD_MAX-1:0] hist_wide = {{NVU_SFD_MAX{1'b0}}, hist_rev, {NVU_SFD_MAX{1'b0}}} >> shift;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NVU_SFD_MAX-1:0] sfd_mask = sfd_long ? {NVU_SFD_MAX{1'b1}} : {{(NVU_SFD_MAX / 2) {1'b0}}, {(NVU_SFD_MAX / 2) {1'b1}}};
  wire [NVU_SFD_MAX-1:0] sfd_ent = hist_wide[NVU_SFD_MAX-1:0] & sfd_mask;
  reg [NVU_SFD_MAX-1:0] neg_hit;
  reg [NVU_SFD_MAX-1:0] zero_hit;

  always @(*) begin
    for (k = 0; k < NVU_SFD_MAX; k = k + 1) begin
      hist_rev[k] = snap_hist_q[NVU_SFD_MAX-1-k];
      neg_hit[k] = sfd_ent[k] & (sfd_tbl[2*k+:2] == NVU_TERN_NEG);
      zero_hit[k] = sfd_ent[k] & (sfd_tbl[2*k+:2] != NVU_TERN_NEG) & (sfd_tbl[2*k+:2] != NVU_TERN_POS);
    end
  end

  // The same shift maps SFD symbol j back to history position rel-1-j
  reg [NVU_SFD_MAX-1:0] neg_rev;
  reg [NVU_SFD_MAX-1:0] zero_rev;

  always @(*) begin
    for (k = 0; k < NVU_SFD_MAX; k = k + 1) begin
      neg_rev[k]  = neg_hit[NVU_SFD_MAX-1-k];
      zero_rev[k] = zero_hit[NVU_SFD_MAX-1-k];
    end
  end

  // Only the low word of each shift is read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [3*NVU_SFD_MAX-1:0] neg_wide = {{NVU_SFD_MAX{1'b0}}, neg_rev, {NVU_SFD_MAX{1'b0}}} >> shift;
  wire [3*NVU_SFD_MAX-1:0] zero_wide = {{NVU_SFD_MAX{1'b0}}, zero_rev, {NVU_SFD_MAX{1'b0}}} >> shift;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [NVU_ACCCNT_W+1:0] loss = {{(NVU_ACCCNT_W - 4) {1'b0}}, neg_sum_q, 1'b0} + {{(NVU_ACCCNT_W - 3) {1'b0}}, zero_sum_q};
  wire [NVU_ACCCNT_W+1:0] total = {2'b00, sum_cnt_q} - loss;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_v_q      <= 1'b0;
      sfd_acc_neg   <= {NVU_SFD_MAX{1'b0}};
      sfd_acc_zero  <= {NVU_SFD_MAX{1'b0}};
      sfd_acc_wt    <= 1'b0;
      snap_hist_q   <= {NVU_SFD_MAX{1'b0}};
      snap_rel_q    <= {NVU_SFD_IDX_W{1'b0}};
      snap_cnt_q    <= {NVU_ACCCNT_W{1'b0}};
      sum_v_q       <= 1'b0;
      neg_sum_q     <= 5'd0;
      zero_sum_q    <= 5'd0;
      sum_cnt_q     <= {NVU_ACCCNT_W{1'b0}};
      sfd_acc_count <= {NVU_ACCCNT_W{1'b0}};
    end else if (rec_start) begin
      snap_v_q      <= 1'b0;
      sum_v_q       <= 1'b0;
      sfd_acc_wt    <= 1'b0;
      sfd_acc_count <= {NVU_ACCCNT_W{1'b0}};
    end else begin
      snap_v_q <= sfd_confirm;
      if (sfd_confirm) begin
        snap_hist_q <= ent_hist;
        snap_rel_q  <= next_sym_q - commit_sym + commit_back;
        snap_cnt_q  <= ent_cnt;
      end

      sum_v_q <= snap_v_q;
      sfd_acc_wt <= snap_v_q;
      if (snap_v_q) begin
        sfd_acc_neg <= neg_wide[NVU_SFD_MAX-1:0];
        sfd_acc_zero <= zero_wide[NVU_SFD_MAX-1:0];
        neg_sum_q <= ones16(neg_hit);
        zero_sum_q <= ones16(zero_hit);
        sum_cnt_q <= snap_cnt_q;
      end

      if (sum_v_q) begin
        sfd_acc_count <= total[NVU_ACCCNT_W+1] ? {NVU_ACCCNT_W{1'b0}} : total[NVU_ACCCNT_W-1:0];
      end
    end
  end

endmodule
