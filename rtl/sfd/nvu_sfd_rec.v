// ============================================================================
// nvu_sfd_rec.v : CIR symbol record and coherent count
// ============================================================================
module nvu_sfd_rec (
    clk,
    rst_n,
    rec_clear,
    rec_start,
    rec_follow,
    rfe_cyc,
    sym_len,
    sfd_long,
    sfd_tbl,
    acc_sym,
    sfd_acc_start,
    sfd_acc_time,
    sfd_acc_freeze,
    sfd_acc_resume,
    sfd_confirm,
    sfd_cancel,
    slip_evt,
    slip_dir,
    dec_valid,
    dec_sym,
    rec_push,
    rec_pop,
    rec_level,
    sfd_acc_count
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_sfd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;
  input wire rec_clear;
  input wire rec_start;
  input wire rec_follow;
  input wire [NVU_CYC_W-1:0] rfe_cyc;
  input wire [NVU_SFD_N_W-1:0] sym_len;
  input wire sfd_long;
  input wire [NVU_SFD_TBL_W-1:0] sfd_tbl;
  input wire [NVU_SFD_IDX_W-1:0] acc_sym;

  input wire sfd_acc_start;
  input wire [NVU_SMPT_W-1:0] sfd_acc_time;
  input wire sfd_acc_freeze;
  input wire sfd_acc_resume;
  input wire sfd_confirm;
  input wire sfd_cancel;
  input wire slip_evt;
  input wire slip_dir;

  input wire dec_valid;
  input wire [NVU_SFD_IDX_W-1:0] dec_sym;

  output wire rec_push;
  output wire rec_pop;
  output reg [NVU_SFD_REC_AW:0] rec_level;
  output reg [NVU_ACCCNT_W-1:0] sfd_acc_count;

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
  // CIR symbol grid in rfe time
  // ==========================================================================
  reg run_q;
  reg started_q;
  reg target_q;
  reg [NVU_SMPT_W-1:0] sym_next_q;

  wire [NVU_SMPT_W-1:0] sym_len_ext = {{(NVU_SMPT_W - NVU_SFD_N_W) {1'b0}}, sym_len};
  wire [NVU_CYC_W-1:0] sym_lag = rfe_cyc - sym_next_q[NVU_SMPT_W-1:NVU_LANE_W];
  wire sym_begin = run_q & ~sym_lag[NVU_CYC_W-1];
  wire target_now = sfd_acc_freeze ? 1'b0 : sfd_acc_resume ? 1'b1 : target_q;
  wire stop = sfd_confirm | sfd_cancel;
  wire [NVU_SMPT_W-1:0] slip_ext = ~slip_evt ? {NVU_SMPT_W{1'b0}} :
                                   (slip_dir == NVU_SLIP_SKIP) ? {NVU_SMPT_W{1'b1}} :
                                   {{(NVU_SMPT_W - 1) {1'b0}}, 1'b1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q      <= 1'b0;
      started_q  <= 1'b0;
      target_q   <= 1'b0;
      sym_next_q <= {NVU_SMPT_W{1'b0}};
    end else if (rec_clear) begin
      run_q     <= 1'b0;
      started_q <= 1'b0;
      target_q  <= 1'b0;
    end else if (sfd_acc_start) begin
      run_q      <= 1'b1;
      started_q  <= 1'b1;
      target_q   <= 1'b1;
      sym_next_q <= sfd_acc_time;
    end else if (run_q) begin
      target_q <= target_now;
      if (stop) run_q <= 1'b0;
      if (sym_begin) sym_next_q <= sym_next_q + sym_len_ext + slip_ext;
      else sym_next_q <= sym_next_q + slip_ext;
    end
  end

  // ==========================================================================
  // Record FIFO, one bit per CIR symbol
  // ==========================================================================
  reg [NVU_SFD_REC_DEPTH-1:0] rec_bits;
  reg [NVU_SFD_REC_AW-1:0] wr_q;
  reg [NVU_SFD_REC_AW-1:0] rd_q;

  wire [NVU_SFD_IDX_W-1:0] sym_from_start = dec_sym - acc_sym;
  wire in_cir = started_q & ~sym_from_start[NVU_SFD_IDX_W-1];

  assign rec_push = sym_begin & ~stop & ~rec_clear;
  assign rec_pop  = dec_valid & in_cir & rec_follow & ~rec_clear;

  wire entered = rec_pop & rec_bits[rd_q];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_bits  <= {NVU_SFD_REC_DEPTH{1'b0}};
      wr_q      <= {NVU_SFD_REC_AW{1'b0}};
      rd_q      <= {NVU_SFD_REC_AW{1'b0}};
      rec_level <= {(NVU_SFD_REC_AW + 1) {1'b0}};
    end else if (rec_clear || sfd_acc_start) begin
      wr_q      <= {NVU_SFD_REC_AW{1'b0}};
      rd_q      <= {NVU_SFD_REC_AW{1'b0}};
      rec_level <= {(NVU_SFD_REC_AW + 1) {1'b0}};
    end else begin
      if (rec_push) begin
        rec_bits[wr_q] <= target_now;
        wr_q           <= wr_q + 1'b1;
      end
      if (rec_pop) rd_q <= rd_q + 1'b1;
      case ({
        rec_push, rec_pop
      })
        2'b10:   rec_level <= rec_level + 1'b1;
        2'b01:   rec_level <= rec_level - 1'b1;
        default: rec_level <= rec_level;
      endcase
    end
  end

  // ==========================================================================
  // Coherent count
  // ==========================================================================
  reg [NVU_SFD_MAX-1:0] ent_hist;
  reg [NVU_ACCCNT_W-1:0] old_cnt;
  wire leaving = sfd_long ? ent_hist[NVU_SFD_MAX-1] : ent_hist[NVU_SFD_MAX/2-1];

  reg [NVU_SFD_MAX-1:0] pos_hit;
  reg [NVU_SFD_MAX-1:0] neg_hit;
  integer pos;

  // SFD element j sits at history position S-1-j once the last symbol is in
  always @(*) begin
    pos_hit = {NVU_SFD_MAX{1'b0}};
    neg_hit = {NVU_SFD_MAX{1'b0}};
    for (k = 0; k < NVU_SFD_MAX; k = k + 1) begin
      pos = (sfd_long ? NVU_SFD_MAX - 1 : NVU_SFD_MAX / 2 - 1) - k;
      if (pos >= 0 && ent_hist[pos[3:0]]) begin
        pos_hit[k] = (sfd_tbl[2*k+:2] == NVU_TERN_POS);
        neg_hit[k] = (sfd_tbl[2*k+:2] == NVU_TERN_NEG);
      end
    end
  end

  wire [4:0] pos_sum = ones16(pos_hit);
  wire [4:0] neg_sum = ones16(neg_hit);
  wire signed [NVU_SFD_SUM_W-1:0] sfd_sum = $signed({1'b0, pos_sum}) - $signed({1'b0, neg_sum});

  wire signed [NVU_ACCCNT_W+1:0] total = $signed(
      {2'b00, old_cnt}
  ) + {{(NVU_ACCCNT_W + 2 - NVU_SFD_SUM_W) {sfd_sum[NVU_SFD_SUM_W-1]}}, sfd_sum};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_hist      <= {NVU_SFD_MAX{1'b0}};
      old_cnt       <= {NVU_ACCCNT_W{1'b0}};
      sfd_acc_count <= {NVU_ACCCNT_W{1'b0}};
    end else if (rec_start) begin
      ent_hist      <= {NVU_SFD_MAX{1'b0}};
      old_cnt       <= {NVU_ACCCNT_W{1'b0}};
      sfd_acc_count <= {NVU_ACCCNT_W{1'b0}};
    end else begin
      if (rec_pop || (dec_valid && rec_follow)) begin
        ent_hist <= {ent_hist[NVU_SFD_MAX-2:0], entered};
        if (leaving && old_cnt != {NVU_ACCCNT_W{1'b1}}) old_cnt <= old_cnt + 1'b1;
      end
      if (sfd_confirm) begin
        if (total < 0) sfd_acc_count <= {NVU_ACCCNT_W{1'b0}};
        else if (total > $signed({2'b00, {NVU_ACCCNT_W{1'b1}}}))
          sfd_acc_count <= {NVU_ACCCNT_W{1'b1}};
        else sfd_acc_count <= total[NVU_ACCCNT_W-1:0];
      end
    end
  end

endmodule
