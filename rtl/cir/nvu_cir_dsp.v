// ============================================================================
// nvu_cir_dsp.v : fold and despread the superperiod into taps
// ============================================================================
module nvu_cir_dsp (
    clk,
    rst_n,
    kill,
    go,
    mode_l4,
    mode_long,
    host_code,
    cfg_cir_shift,
    dsp_rd,
    dsp_a_word,
    dsp_b_word,
    dsp_a_data,
    dsp_b_data,
    wr_take,
    wr_v,
    wr_tap,
    wr_i,
    wr_q,
    wr_sat,
    dsp_fin
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_cir_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer LONG_CODE_LEN = NVU_CIR_LC_LONG;
  parameter integer MAX_SPREAD = NVU_CIR_ACCS / NVU_CIR_SLOTS;

  localparam integer BK = NVU_ACC_BANKS;
  localparam integer AW = NVU_ACC_AW;
  localparam integer DW = NVU_CIR_W;
  localparam integer FW = NVU_CIR_FOLD_W;
  localparam integer HW = NVU_CIR_H_W;
  localparam integer NA = NVU_CIR_SLOTS * MAX_SPREAD;
  localparam integer NS = NVU_CIR_SLOTS;
  localparam integer LCM = LONG_CODE_LEN;
  localparam integer CP = NVU_CIR_CODE_POS;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;
  input wire kill;
  input wire go;
  input wire mode_l4;
  input wire mode_long;
  input wire [NVU_CODE_W-1:0] host_code;
  input wire [NVU_CIR_SHIFT_W-1:0] cfg_cir_shift;

  output wire dsp_rd;
  output reg [BK*AW-1:0] dsp_a_word;
  output reg [BK*AW-1:0] dsp_b_word;
  input wire [BK*2*DW-1:0] dsp_a_data;
  input wire [BK*2*DW-1:0] dsp_b_data;

  input wire wr_take;
  output reg wr_v;
  output reg [NVU_TAP_W-1:0] wr_tap;
  output reg [DW-1:0] wr_i;
  output reg [DW-1:0] wr_q;
  output reg wr_sat;
  output wire dsp_fin;

  // Ternary product, widened to the accumulator
  function signed [HW-1:0] tern;
    input [1:0] code;
    input signed [FW-1:0] value;
    begin
      if (code == NVU_TERN_POS) begin
        tern = {{(HW - FW) {value[FW-1]}}, value};
      end else if (code == NVU_TERN_NEG) begin
        tern = -{{(HW - FW) {value[FW-1]}}, value};
      end else begin
        tern = {HW{1'b0}};
      end
    end
  endfunction

  // ==========================================================================
  // Mode
  // ==========================================================================
  wire [NVU_TAP_W-1:0] sym_len = mode_l4 ?
      (mode_long ? NVU_CIR_N_L4_LONG : NVU_CIR_N_L4_SHORT) :
      (mode_long ? NVU_CIR_N_L2_LONG : NVU_CIR_N_L2_SHORT);
  wire [NVU_CIR_GROUP_W-1:0] group_last = mode_long ? 6'd63 : 6'd15;
  wire [NVU_CIR_BLOCK_W-1:0] block_last = mode_long ? 4'd15 : 4'd3;

  // ==========================================================================
  // Group issue
  // ==========================================================================
  reg run_q;
  reg issued_q;
  reg [NVU_CIR_BLOCK_W-1:0] block_q;
  reg [NVU_CIR_GROUP_W-1:0] group_q;
  reg [5:0] out_count;
  reg [NVU_CIR_SHIFT_W-1:0] shift_q;

  wire group_end = (group_q == group_last);
  wire issue = run_q & ~issued_q & ~(group_end & (out_count != 6'd0));
  wire [NVU_TAP_W-1:0] m0 = mode_l4 ? {group_q, 3'b000} : {1'b0, group_q, 2'b00};

  // Port A reads copies 0 and 2 of a folded tap, port B copies 1 and 3
  reg [NVU_CIR_ENT_W-1:0] ent_a[0:NS-1];
  reg [NVU_CIR_ENT_W-1:0] ent_b[0:NS-1];
  reg [NVU_CIR_ENT_W-1:0] copy1;
  reg [NVU_CIR_ENT_W-1:0] copy2;
  reg [NVU_CIR_ENT_W-1:0] copy3;
  integer s;
  integer b;

  always @* begin
    copy1 = {1'b0, sym_len};
    copy2 = {sym_len, 1'b0};
    copy3 = {sym_len, 1'b0} + {1'b0, sym_len};
    for (s = 0; s < NS; s = s + 1) begin
      if (mode_l4) begin
        ent_a[s] = {1'b0, m0} + s[NVU_CIR_ENT_W-1:0];
        ent_b[s] = {1'b0, m0} + copy1 + s[NVU_CIR_ENT_W-1:0];
      end else if (s < 4) begin
        ent_a[s] = {1'b0, m0} + s[NVU_CIR_ENT_W-1:0];
        ent_b[s] = {1'b0, m0} + copy1 + s[NVU_CIR_ENT_W-1:0];
      end else begin
        ent_a[s] = {1'b0, m0} + copy2 + s[NVU_CIR_ENT_W-1:0] - 10'd4;
        ent_b[s] = {1'b0, m0} + copy3 + s[NVU_CIR_ENT_W-1:0] - 10'd4;
      end
    end

    // Every bank is read by exactly one slot per port
    for (b = 0; b < BK; b = b + 1) begin
      dsp_a_word[b*AW+:AW] = {AW{1'b0}};
      dsp_b_word[b*AW+:AW] = {AW{1'b0}};
      for (s = 0; s < NS; s = s + 1) begin
        if (ent_a[s][2:0] == b[2:0]) begin
          dsp_a_word[b*AW+:AW] = dsp_a_word[b*AW+:AW] | ent_a[s][NVU_CIR_ENT_W-1:3];
        end
        if (ent_b[s][2:0] == b[2:0]) begin
          dsp_b_word[b*AW+:AW] = dsp_b_word[b*AW+:AW] | ent_b[s][NVU_CIR_ENT_W-1:3];
        end
      end
    end
  end

  assign dsp_rd = issue;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q    <= 1'b0;
      issued_q <= 1'b0;
      block_q  <= {NVU_CIR_BLOCK_W{1'b0}};
      group_q  <= {NVU_CIR_GROUP_W{1'b0}};
      shift_q  <= {NVU_CIR_SHIFT_W{1'b0}};
    end else if (kill) begin
      run_q    <= 1'b0;
      issued_q <= 1'b0;
    end else if (go) begin
      run_q    <= 1'b1;
      issued_q <= 1'b0;
      block_q  <= {NVU_CIR_BLOCK_W{1'b0}};
      group_q  <= {NVU_CIR_GROUP_W{1'b0}};
      shift_q  <= cfg_cir_shift;
    end else begin
      if (dsp_fin) begin
        run_q <= 1'b0;
      end
      if (issue) begin
        if (group_end) begin
          group_q <= {NVU_CIR_GROUP_W{1'b0}};
          block_q <= block_q + 1'b1;
          if (block_q == block_last) begin
            issued_q <= 1'b1;
          end
        end else begin
          group_q <= group_q + 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Read return and fold
  // ==========================================================================
  reg rd_v;
  reg rd_first;
  reg rd_last;
  reg [NVU_CIR_BLOCK_W-1:0] rd_block;
  reg [2:0] rd_bank_a[0:NS-1];
  reg [2:0] rd_bank_b[0:NS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_v <= 1'b0;
    end else begin
      rd_v <= issue & ~kill;
    end
  end

  always @(posedge clk) begin
    rd_first <= (group_q == {NVU_CIR_GROUP_W{1'b0}});
    rd_last  <= group_end;
    rd_block <= block_q;
    for (s = 0; s < NS; s = s + 1) begin
      rd_bank_a[s] <= ent_a[s][2:0];
      rd_bank_b[s] <= ent_b[s][2:0];
    end
  end

  reg signed [DW-1:0] slot_a_i[0:NS-1];
  reg signed [DW-1:0] slot_a_q[0:NS-1];
  reg signed [DW-1:0] slot_b_i[0:NS-1];
  reg signed [DW-1:0] slot_b_q[0:NS-1];
  reg signed [FW-1:0] fold_i[0:NS-1];
  reg signed [FW-1:0] fold_q[0:NS-1];
  reg [2*DW-1:0] word_a;
  reg [2*DW-1:0] word_b;
  integer d;

  always @* begin
    for (s = 0; s < NS; s = s + 1) begin
      word_a = dsp_a_data[rd_bank_a[s]*2*DW+:2*DW];
      word_b = dsp_b_data[rd_bank_b[s]*2*DW+:2*DW];
      slot_a_i[s] = word_a[DW-1:0];
      slot_a_q[s] = word_a[2*DW-1:DW];
      slot_b_i[s] = word_b[DW-1:0];
      slot_b_q[s] = word_b[2*DW-1:DW];
    end
    for (d = 0; d < NS; d = d + 1) begin
      if (mode_l4) begin
        fold_i[d] = {{(FW - DW) {slot_a_i[d][DW-1]}}, slot_a_i[d]} + {{(FW - DW) {slot_b_i[d][DW-1]}}, slot_b_i[d]};
        fold_q[d] = {{(FW - DW) {slot_a_q[d][DW-1]}}, slot_a_q[d]} + {{(FW - DW) {slot_b_q[d][DW-1]}}, slot_b_q[d]};
      end else if (d < 4) begin
        fold_i[d] = {{(FW - DW) {slot_a_i[d][DW-1]}}, slot_a_i[d]} + {{(FW - DW) {slot_a_i[d+4][DW-1]}}, slot_a_i[d+4]} +
            {{(FW - DW) {slot_b_i[d][DW-1]}}, slot_b_i[d]} + {{(FW - DW) {slot_b_i[d+4][DW-1]}}, slot_b_i[d+4]};
        fold_q[d] = {{(FW - DW) {slot_a_q[d][DW-1]}}, slot_a_q[d]} + {{(FW - DW) {slot_a_q[d+4][DW-1]}}, slot_a_q[d+4]} +
            {{(FW - DW) {slot_b_q[d][DW-1]}}, slot_b_q[d]} + {{(FW - DW) {slot_b_q[d+4][DW-1]}}, slot_b_q[d+4]};
      end else begin
        fold_i[d] = {FW{1'b0}};
        fold_q[d] = {FW{1'b0}};
      end

      // Last group of a block carries only L folded taps
      if (rd_last && (mode_l4 ? (d >= 4) : (d >= 2))) begin
        fold_i[d] = {FW{1'b0}};
        fold_q[d] = {FW{1'b0}};
      end
    end
  end

  reg f_v;
  reg f_first;
  reg f_last;
  reg [NVU_CIR_BLOCK_W-1:0] f_block;
  reg signed [FW-1:0] f_i[0:NS-1];
  reg signed [FW-1:0] f_q[0:NS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_v <= 1'b0;
    end else begin
      f_v <= rd_v & ~kill;
    end
  end

  always @(posedge clk) begin
    f_first <= rd_first;
    f_last  <= rd_last;
    f_block <= rd_block;
    for (d = 0; d < NS; d = d + 1) begin
      f_i[d] <= fold_i[d];
      f_q[d] <= fold_q[d];
    end
  end

  // ==========================================================================
  // Code register
  // ==========================================================================
  // Element x holds c[(x - 7 + 2t - 8b) mod Lc] for group t of block b, so
  // every accumulator reads fixed positions 0 to 8.
  reg [2*LCM-1:0] code_q;
  reg [2*LCM-1:0] code_load;
  reg [2*LCM-1:0] code_step;
  reg [2*LCM-1:0] code_back;
  integer x;

  always @* begin
    for (x = 0; x < LCM; x = x + 1) begin
      // Load rotated by seven
      if (x >= CP) begin
        code_load[2*x+:2] = host_code[2*(x-CP)+:2];
      end else if (mode_long) begin
        code_load[2*x+:2] = host_code[2*(x+LCM-CP)+:2];
      end else begin
        code_load[2*x+:2] = host_code[2*(x+NVU_CIR_LC_SHORT-CP)+:2];
      end

      // Advance by two per group
      if (x + 2 < NVU_CIR_LC_SHORT) begin
        code_step[2*x+:2] = code_q[2*(x+2)+:2];
      end else if (x < NVU_CIR_LC_SHORT) begin
        code_step[2*x+:2] = mode_long ? code_q[2*(x+2)+:2] : code_q[2*(x+2-NVU_CIR_LC_SHORT)+:2];
      end else if (x + 2 < LCM) begin
        code_step[2*x+:2] = code_q[2*(x+2)+:2];
      end else begin
        code_step[2*x+:2] = code_q[2*(x+2-LCM)+:2];
      end

      // Back by seven at a block change
      if (x >= CP) begin
        code_back[2*x+:2] = code_q[2*(x-CP)+:2];
      end else if (mode_long) begin
        code_back[2*x+:2] = code_q[2*(x+LCM-CP)+:2];
      end else begin
        code_back[2*x+:2] = code_q[2*(x+NVU_CIR_LC_SHORT-CP)+:2];
      end
    end
  end

  always @(posedge clk) begin
    if (go) begin
      code_q <= code_load;
    end else if (f_v) begin
      code_q <= f_last ? code_back : code_step;
    end
  end

  // ==========================================================================
  // Accumulators
  // ==========================================================================
  reg signed [HW-1:0] acc_i[0:NA-1];
  reg signed [HW-1:0] acc_q[0:NA-1];
  reg signed [HW-1:0] nxt_i[0:NA-1];
  reg signed [HW-1:0] nxt_q[0:NA-1];
  reg [1:0] code0;
  reg [1:0] code1;
  reg signed [FW-1:0] fold0_i;
  reg signed [FW-1:0] fold0_q;
  reg signed [FW-1:0] fold1_i;
  reg signed [FW-1:0] fold1_q;
  integer r;
  integer p;

  // Accumulator r takes folded lanes r mod L and r mod L + L with code
  // positions 7 - r div L and 8 - r div L. Only 16 are used for L = 2.
  always @* begin
    for (r = 0; r < NA; r = r + 1) begin
      if (mode_l4) begin
        p = r >> 2;
        fold0_i = f_i[r&3];
        fold0_q = f_q[r&3];
        fold1_i = f_i[(r&3)+4];
        fold1_q = f_q[(r&3)+4];
      end else begin
        p = r >> 1;
        fold0_i = f_i[r&1];
        fold0_q = f_q[r&1];
        fold1_i = f_i[(r&1)+2];
        fold1_q = f_q[(r&1)+2];
      end
      if (p <= CP) begin
        code0 = code_q[2*(CP-p)+:2];
        code1 = code_q[2*(CP+1-p)+:2];
      end else begin
        code0 = NVU_TERN_ZERO;
        code1 = NVU_TERN_ZERO;
      end

      nxt_i[r] = (f_first ? {HW{1'b0}} : acc_i[r]) + tern(code0, fold0_i) + tern(code1, fold1_i);
      nxt_q[r] = (f_first ? {HW{1'b0}} : acc_q[r]) + tern(code0, fold0_q) + tern(code1, fold1_q);
    end
  end

  always @(posedge clk) begin
    if (f_v) begin
      for (r = 0; r < NA; r = r + 1) begin
        acc_i[r] <= nxt_i[r];
        acc_q[r] <= nxt_q[r];
      end
    end
  end

  // ==========================================================================
  // Output register
  // ==========================================================================
  reg copy_v;
  reg [NVU_CIR_BLOCK_W-1:0] copy_block;
  reg signed [HW-1:0] out_i[0:NA-1];
  reg signed [HW-1:0] out_q[0:NA-1];
  reg [NVU_TAP_W-1:0] out_tap;

  wire [NVU_TAP_W-1:0] block_tap = mode_l4 ? {copy_block, 5'd0} : {1'b0, copy_block, 4'd0};
  wire [NVU_TAP_W-1:0] block_rest = sym_len - block_tap;
  wire [5:0] block_size = mode_l4 ? 6'd32 : 6'd16;
  wire [5:0] block_count = (block_rest >= {3'b000, block_size}) ? block_size : block_rest[5:0];
  wire move = (out_count != 6'd0) & (~wr_v | wr_take);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_v    <= 1'b0;
      out_count <= 6'd0;
    end else if (kill) begin
      copy_v    <= 1'b0;
      out_count <= 6'd0;
    end else begin
      copy_v <= f_v & f_last;
      if (copy_v) begin
        out_count <= block_count;
      end else if (move) begin
        out_count <= out_count - 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_tap <= {NVU_TAP_W{1'b0}};
    end else if (copy_v) begin
      out_tap <= block_tap;
    end else if (move) begin
      out_tap <= out_tap + 1'b1;
    end
  end

  always @(posedge clk) begin
    copy_block <= f_block;
    if (copy_v) begin
      for (r = 0; r < NA; r = r + 1) begin
        out_i[r] <= acc_i[r];
        out_q[r] <= acc_q[r];
      end
    end else if (move) begin
      for (r = 0; r < NA - 1; r = r + 1) begin
        out_i[r] <= out_i[r+1];
        out_q[r] <= out_q[r+1];
      end
    end
  end

  // ==========================================================================
  // Rounding
  // ==========================================================================
  wire signed [HW-1:0] head_i = out_i[0];
  wire signed [HW-1:0] head_q = out_q[0];
  wire [5:0] round_pos = {2'b00, shift_q} - 6'd1;
  wire round_i = (shift_q != 0) & head_i[round_pos];
  wire round_q = (shift_q != 0) & head_q[round_pos];
  wire signed [HW-1:0] scaled_i = (head_i >>> shift_q) + $signed({{(HW - 1) {1'b0}}, round_i});
  wire signed [HW-1:0] scaled_q = (head_q >>> shift_q) + $signed({{(HW - 1) {1'b0}}, round_q});
  wire over_i = (scaled_i > $signed({{(HW - DW + 1) {1'b0}}, {(DW - 1) {1'b1}}}));
  wire under_i = (scaled_i < $signed({{(HW - DW + 1) {1'b1}}, {(DW - 1) {1'b0}}}));
  wire over_q = (scaled_q > $signed({{(HW - DW + 1) {1'b0}}, {(DW - 1) {1'b1}}}));
  wire under_q = (scaled_q < $signed({{(HW - DW + 1) {1'b1}}, {(DW - 1) {1'b0}}}));
  wire [DW-1:0] tap_i = over_i ? {1'b0, {(DW - 1) {1'b1}}} : (under_i ? {1'b1, {(DW - 1) {1'b0}}} : scaled_i[DW-1:0]);
  wire [DW-1:0] tap_q = over_q ? {1'b0, {(DW - 1) {1'b1}}} : (under_q ? {1'b1, {(DW - 1) {1'b0}}} : scaled_q[DW-1:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_v <= 1'b0;
    end else if (kill) begin
      wr_v <= 1'b0;
    end else if (move) begin
      wr_v <= 1'b1;
    end else if (wr_take) begin
      wr_v <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_tap <= {NVU_TAP_W{1'b0}};
    end else if (move) begin
      wr_tap <= out_tap;
    end
  end

  always @(posedge clk) begin
    if (move) begin
      wr_i   <= tap_i;
      wr_q   <= tap_q;
      wr_sat <= over_i | under_i | over_q | under_q;
    end
  end

  // ==========================================================================
  // Completion
  // ==========================================================================
  assign dsp_fin = run_q & issued_q & ~rd_v & ~f_v & ~copy_v & (out_count == 6'd0) & ~wr_v;

endmodule
