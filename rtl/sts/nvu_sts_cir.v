// ============================================================================
// nvu_sts_cir.v : STS CIR accumulator of one chain
// ============================================================================
module nvu_sts_cir (
    clk,
    rst_n,
    rt_enter,
    rt_repeat,
    rt_skip,
    rt_lane,
    in_i,
    in_q,
    mid_en,
    acc_clear,
    acc_en,
    acc_p4,
    acc_phase,
    acc_win,
    part_report,
    part_clear,
    peak_tap,
    rd_en,
    rd_tap,
    cir_i,
    cir_q,
    part_i,
    part_q,
    cir_sat
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_sts_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire rt_enter;
  input wire rt_repeat;
  input wire rt_skip;
  input wire [NVU_LANE_W-1:0] rt_lane;
  input wire [NVU_LANES*NVU_SMP_W-1:0] in_i;
  input wire [NVU_LANES*NVU_SMP_W-1:0] in_q;
  input wire mid_en;
  input wire acc_clear;
  input wire acc_en;
  input wire acc_p4;
  input wire [2:0] acc_phase;
  input wire [2*NVU_STS_WIN-1:0] acc_win;
  input wire part_report;
  input wire part_clear;
  input wire [NVU_STS_TAP_W-1:0] peak_tap;
  input wire rd_en;
  input wire [NVU_STS_TAP_W-1:0] rd_tap;
  output reg [NVU_STS_ACC_W-1:0] cir_i;
  output reg [NVU_STS_ACC_W-1:0] cir_q;
  output reg [NVU_STS_ACC_W-1:0] part_i;
  output reg [NVU_STS_ACC_W-1:0] part_q;
  output reg cir_sat;

  parameter integer STS_TAPS = NVU_STS_TAPS;

  localparam integer SW = NVU_STS_SLOT_W;
  localparam integer TW = NVU_STS_TERM_W;
  localparam integer AW = NVU_STS_ACC_W;

  // ==========================================================================
  // Slot alignment
  // ==========================================================================
  // Slot s holds the sample at cycle base position + s. A REPEAT merges the two samples
  // that share a position, and a SKIP leaves its slot empty and pushes lane 7 into slot 8.
  reg [NVU_STS_SLOTS*SW-1:0] slot_i_q;
  reg [NVU_STS_SLOTS*SW-1:0] slot_q_q;
  reg [NVU_STS_SLOTS*SW-1:0] slot_i_next;
  reg [NVU_STS_SLOTS*SW-1:0] slot_q_next;

  function automatic [SW-1:0] lane_of;
    input [NVU_LANES*NVU_SMP_W-1:0] lanes;
    input integer index;
    begin
      lane_of = {
        {(SW - NVU_SMP_W) {lanes[index*NVU_SMP_W+NVU_SMP_W-1]}}, lanes[index*NVU_SMP_W+:NVU_SMP_W]
      };
    end
  endfunction

  wire [31:0] lane_at = {29'd0, rt_lane};

  integer s;
  always @(*) begin
    slot_i_next = {(NVU_STS_SLOTS * SW) {1'b0}};
    slot_q_next = {(NVU_STS_SLOTS * SW) {1'b0}};
    for (s = 0; s < NVU_STS_SLOTS; s = s + 1) begin
      if (rt_repeat) begin
        if (s + 1 < lane_at) begin
          slot_i_next[s*SW+:SW] = lane_of(in_i, s);
          slot_q_next[s*SW+:SW] = lane_of(in_q, s);
        end else if (s + 1 == lane_at) begin
          slot_i_next[s*SW+:SW] = lane_of(in_i, s) + lane_of(in_i, s + 1);
          slot_q_next[s*SW+:SW] = lane_of(in_q, s) + lane_of(in_q, s + 1);
        end else if (s < NVU_LANES - 1) begin
          slot_i_next[s*SW+:SW] = lane_of(in_i, s + 1);
          slot_q_next[s*SW+:SW] = lane_of(in_q, s + 1);
        end
      end else if (rt_skip) begin
        if (s < lane_at) begin
          slot_i_next[s*SW+:SW] = lane_of(in_i, s);
          slot_q_next[s*SW+:SW] = lane_of(in_q, s);
        end else if (s > lane_at) begin
          slot_i_next[s*SW+:SW] = lane_of(in_i, s - 1);
          slot_q_next[s*SW+:SW] = lane_of(in_q, s - 1);
        end
      end else if (s < NVU_LANES) begin
        slot_i_next[s*SW+:SW] = lane_of(in_i, s);
        slot_q_next[s*SW+:SW] = lane_of(in_q, s);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_i_q <= {(NVU_STS_SLOTS * SW) {1'b0}};
      slot_q_q <= {(NVU_STS_SLOTS * SW) {1'b0}};
    end else if (rt_enter) begin
      slot_i_q <= slot_i_next;
      slot_q_q <= slot_q_next;
    end
  end

  // Second stage waits for the pulse window and holds both signs, so the taps only select
  reg [NVU_STS_SLOTS*SW-1:0] pos_i_q;
  reg [NVU_STS_SLOTS*SW-1:0] pos_q_q;
  reg [NVU_STS_SLOTS*SW-1:0] neg_i_q;
  reg [NVU_STS_SLOTS*SW-1:0] neg_q_q;

  integer n;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos_i_q <= {(NVU_STS_SLOTS * SW) {1'b0}};
      pos_q_q <= {(NVU_STS_SLOTS * SW) {1'b0}};
      neg_i_q <= {(NVU_STS_SLOTS * SW) {1'b0}};
      neg_q_q <= {(NVU_STS_SLOTS * SW) {1'b0}};
    end else if (mid_en) begin
      pos_i_q <= slot_i_q;
      pos_q_q <= slot_q_q;
      for (n = 0; n < NVU_STS_SLOTS; n = n + 1) begin
        neg_i_q[n*SW+:SW] <= -slot_i_q[n*SW+:SW];
        neg_q_q[n*SW+:SW] <= -slot_q_q[n*SW+:SW];
      end
    end
  end

  // ==========================================================================
  // Ternary weighting
  // ==========================================================================
  function automatic [TW-1:0] weigh;
    input [1:0] weight;
    input [SW-1:0] plus;
    input [SW-1:0] minus;
    reg [SW-1:0] value;
    begin
      value = weight[1] ? minus : plus;
      weigh = weight[0] ? {{(TW - SW) {value[SW-1]}}, value} : {TW{1'b0}};
    end
  endfunction

  function automatic [1:0] win_at;
    input [2*NVU_STS_WIN-1:0] win;
    input integer index;
    begin
      win_at = win[2*index+:2];
    end
  endfunction

  // ==========================================================================
  // Taps
  // ==========================================================================
  reg [STS_TAPS*AW-1:0] acc_i_q;
  reg [STS_TAPS*AW-1:0] acc_q_q;
  wire [STS_TAPS*TW-1:0] term_i;
  wire [STS_TAPS*TW-1:0] term_q;
  wire [STS_TAPS-1:0] tap_sat;

  genvar tap;
  generate
    for (tap = 0; tap < STS_TAPS; tap = tap + 1) begin : g_tap
      localparam integer A8 = tap / 8;
      localparam integer B8 = tap % 8;
      localparam integer A4 = tap / 4;
      localparam integer B4 = tap % 4;
      localparam [2:0] B8_SEL = B8[2:0];
      localparam [1:0] B4_SEL = B4[1:0];

      reg [2:0] sel_a;
      reg [1:0] weight_a;
      reg [1:0] weight_b;
      reg [1:0] weight_8;

      // Slot and pulse of each term, from the cycle phase. Tap 0 compares against zero.
      /* verilator lint_off CMPCONST */
      always @(*) begin
        if (acc_p4) begin
          sel_a    = {1'b0, B4_SEL - acc_phase[1:0]};
          weight_a = (B4_SEL < acc_phase[1:0]) ? win_at(acc_win, A4 + 1) : win_at(acc_win, A4 + 2);
          weight_b = (B4_SEL < acc_phase[1:0]) ? win_at(acc_win, A4) : win_at(acc_win, A4 + 1);
          weight_8 = (B4_SEL == acc_phase[1:0]) ? win_at(acc_win, A4) : NVU_TERN_ZERO;
        end else begin
          sel_a    = B8_SEL - acc_phase;
          weight_a = (B8_SEL < acc_phase) ? win_at(acc_win, A8 + 1) : win_at(acc_win, A8 + 2);
          weight_b = NVU_TERN_ZERO;
          weight_8 = (B8_SEL == acc_phase) ? win_at(acc_win, A8 + 1) : NVU_TERN_ZERO;
        end
      end
      /* verilator lint_on CMPCONST */

      wire [2:0] sel_b = {1'b1, sel_a[1:0]};
      wire [TW-1:0] term_a_i = weigh(weight_a, pos_i_q[sel_a*SW+:SW], neg_i_q[sel_a*SW+:SW]);
      wire [TW-1:0] term_b_i = weigh(weight_b, pos_i_q[sel_b*SW+:SW], neg_i_q[sel_b*SW+:SW]);
      wire [TW-1:0] term_8_i = weigh(weight_8, pos_i_q[8*SW+:SW], neg_i_q[8*SW+:SW]);
      wire [TW-1:0] term_a_q = weigh(weight_a, pos_q_q[sel_a*SW+:SW], neg_q_q[sel_a*SW+:SW]);
      wire [TW-1:0] term_b_q = weigh(weight_b, pos_q_q[sel_b*SW+:SW], neg_q_q[sel_b*SW+:SW]);
      wire [TW-1:0] term_8_q = weigh(weight_8, pos_q_q[8*SW+:SW], neg_q_q[8*SW+:SW]);
      wire [TW-1:0] sum_i = term_a_i + term_b_i + term_8_i;
      wire [TW-1:0] sum_q = term_a_q + term_b_q + term_8_q;

      assign term_i[tap*TW+:TW] = sum_i;
      assign term_q[tap*TW+:TW] = sum_q;

      // Saturating accumulate
      wire [AW-1:0] acc_i = acc_i_q[tap*AW+:AW];
      wire [AW-1:0] acc_q = acc_q_q[tap*AW+:AW];
      wire [AW:0] next_i = {acc_i[AW-1], acc_i} + {{(AW + 1 - TW) {sum_i[TW-1]}}, sum_i};
      wire [AW:0] next_q = {acc_q[AW-1], acc_q} + {{(AW + 1 - TW) {sum_q[TW-1]}}, sum_q};
      wire over_i = (next_i[AW] != next_i[AW-1]);
      wire over_q = (next_q[AW] != next_q[AW-1]);

      assign tap_sat[tap] = acc_en & (over_i | over_q);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          acc_i_q[tap*AW+:AW] <= {AW{1'b0}};
          acc_q_q[tap*AW+:AW] <= {AW{1'b0}};
        end else if (acc_clear) begin
          acc_i_q[tap*AW+:AW] <= {AW{1'b0}};
          acc_q_q[tap*AW+:AW] <= {AW{1'b0}};
        end else if (acc_en) begin
          acc_i_q[tap*AW+:AW] <= over_i ? {next_i[AW], {(AW - 1) {~next_i[AW]}}} : next_i[AW-1:0];
          acc_q_q[tap*AW+:AW] <= over_q ? {next_q[AW], {(AW - 1) {~next_q[AW]}}} : next_q[AW-1:0];
        end
      end
    end
  endgenerate

  // Taps missing from a reduced build read as zero
  wire [NVU_STS_TAPS*AW-1:0] read_i;
  wire [NVU_STS_TAPS*AW-1:0] read_q;
  wire [NVU_STS_TAPS*TW-1:0] pick_term_i;
  wire [NVU_STS_TAPS*TW-1:0] pick_term_q;

  generate
    if (STS_TAPS < NVU_STS_TAPS) begin : g_pad
      assign read_i      = {{((NVU_STS_TAPS - STS_TAPS) * AW) {1'b0}}, acc_i_q};
      assign read_q      = {{((NVU_STS_TAPS - STS_TAPS) * AW) {1'b0}}, acc_q_q};
      assign pick_term_i = {{((NVU_STS_TAPS - STS_TAPS) * TW) {1'b0}}, term_i};
      assign pick_term_q = {{((NVU_STS_TAPS - STS_TAPS) * TW) {1'b0}}, term_q};
    end else begin : g_full
      assign read_i      = acc_i_q;
      assign read_q      = acc_q_q;
      assign pick_term_i = term_i;
      assign pick_term_q = term_q;
    end
  endgenerate

  // ==========================================================================
  // Saturation flag, partial sums and read port
  // ==========================================================================
  // The partial sums add the taps of the coarse peak slot (four at P = 8, two at P = 4),
  // because the true peak can lie up to L - 1 taps after the slot start, where a single
  // tap of a narrow pulse carries little more than the sidelobes of its neighbours.
  localparam integer SlotTaps = 4;
  localparam integer SumW = TW + 2;

  reg [SlotTaps*SumW-1:0] slot_term_i_q;
  reg [SlotTaps*SumW-1:0] slot_term_q_q;
  reg [SumW-1:0] peak_term_i_q;
  reg [SumW-1:0] peak_term_q_q;
  reg [1:0] peak_en_q;
  reg [1:0] peak_report_q;
  reg [1:0] peak_clear_q;

  wire [SumW-1:0] slot_sum_i;
  wire [SumW-1:0] slot_sum_q;
  wire [AW-1:0] peak_ext_i = {{(AW - SumW) {peak_term_i_q[SumW-1]}}, peak_term_i_q};
  wire [AW-1:0] peak_ext_q = {{(AW - SumW) {peak_term_q_q[SumW-1]}}, peak_term_q_q};
  reg [AW-1:0] run_i_q;
  reg [AW-1:0] run_q_q;

  // Slot taps past tap 63 or past L contribute nothing
  genvar slot_tap;
  generate
    for (slot_tap = 0; slot_tap < SlotTaps; slot_tap = slot_tap + 1) begin : g_slot_tap
      wire [NVU_STS_TAP_W:0] index = {1'b0, peak_tap} + slot_tap;
      wire in_slot = ~index[NVU_STS_TAP_W] & (~acc_p4 | (slot_tap < 2));
      wire [TW-1:0] pick_i = pick_term_i[index[NVU_STS_TAP_W-1:0]*TW+:TW];
      wire [TW-1:0] pick_q = pick_term_q[index[NVU_STS_TAP_W-1:0]*TW+:TW];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          slot_term_i_q[slot_tap*SumW+:SumW] <= {SumW{1'b0}};
          slot_term_q_q[slot_tap*SumW+:SumW] <= {SumW{1'b0}};
        end else if (acc_en) begin
          slot_term_i_q[slot_tap*SumW+:SumW] <= in_slot ? {{(SumW - TW) {pick_i[TW-1]}}, pick_i} :
              {SumW{1'b0}};
          slot_term_q_q[slot_tap*SumW+:SumW] <= in_slot ? {{(SumW - TW) {pick_q[TW-1]}}, pick_q} :
              {SumW{1'b0}};
        end
      end
    end
  endgenerate

  assign slot_sum_i = slot_term_i_q[0+:SumW] + slot_term_i_q[SumW+:SumW] +
      slot_term_i_q[2*SumW+:SumW] + slot_term_i_q[3*SumW+:SumW];
  assign slot_sum_q = slot_term_q_q[0+:SumW] + slot_term_q_q[SumW+:SumW] +
      slot_term_q_q[2*SumW+:SumW] + slot_term_q_q[3*SumW+:SumW];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cir_sat       <= 1'b0;
      peak_term_i_q <= {SumW{1'b0}};
      peak_term_q_q <= {SumW{1'b0}};
      peak_en_q     <= 2'b00;
      peak_report_q <= 2'b00;
      peak_clear_q  <= 2'b00;
      run_i_q       <= {AW{1'b0}};
      run_q_q       <= {AW{1'b0}};
      part_i        <= {AW{1'b0}};
      part_q        <= {AW{1'b0}};
      cir_i         <= {AW{1'b0}};
      cir_q         <= {AW{1'b0}};
    end else begin
      if (acc_clear) cir_sat <= 1'b0;
      else if (|tap_sat) cir_sat <= 1'b1;

      // Slot terms, then their sum, then the running partial
      peak_en_q     <= {peak_en_q[0], acc_en};
      peak_report_q <= {peak_report_q[0], acc_en & part_report};
      peak_clear_q  <= {peak_clear_q[0], part_clear};
      if (peak_en_q[0]) begin
        peak_term_i_q <= slot_sum_i;
        peak_term_q_q <= slot_sum_q;
      end

      if (peak_clear_q[1]) begin
        run_i_q <= {AW{1'b0}};
        run_q_q <= {AW{1'b0}};
      end else if (peak_report_q[1]) begin
        part_i  <= run_i_q;
        part_q  <= run_q_q;
        run_i_q <= peak_ext_i;
        run_q_q <= peak_ext_q;
      end else if (peak_en_q[1]) begin
        run_i_q <= run_i_q + peak_ext_i;
        run_q_q <= run_q_q + peak_ext_q;
      end

      if (rd_en) begin
        cir_i <= read_i[rd_tap*AW+:AW];
        cir_q <= read_q[rd_tap*AW+:AW];
      end
    end
  end

endmodule
