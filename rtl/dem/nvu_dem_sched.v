// ============================================================================
// nvu_dem_sched.v : burst schedule, scrambler and slip tracking
// ============================================================================
module nvu_dem_sched (
    clk,
    rst_n,
    flush,
    start_phr,
    start_pay,
    phr_time,
    slip_from,
    pay_syms,
    pay_rate,
    cfg_prf,
    host_code,
    str_cyc,
    str_slip,
    str_slip_dir,
    str_slip_lane,
    lane_act,
    lane_neg,
    lane_bin,
    bin_start,
    bin_end,
    sym_last,
    busy,
    late
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_dem_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SeedW = 14;
  localparam integer LfsrW = 15;
  localparam integer ChipW = NVU_DEM_CHIPS_MAX;
  localparam integer LenW = 5;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire start_phr;
  input wire start_pay;
  input wire [NVU_SMPT_W-1:0] phr_time;
  input wire [NVU_SMPT_W-1:0] slip_from;
  input wire [NVU_DEM_SYMCNT_W-1:0] pay_syms;
  input wire pay_rate;
  input wire cfg_prf;
  input wire [2*SeedW-1:0] host_code;
  input wire [NVU_CYC_W-1:0] str_cyc;
  input wire str_slip;
  input wire str_slip_dir;
  input wire [NVU_LANE_W-1:0] str_slip_lane;
  output reg [NVU_LANES-1:0] lane_act;
  output reg [NVU_LANES-1:0] lane_neg;
  output reg [NVU_LANES-1:0] lane_bin;
  output reg [1:0] bin_start;
  output reg [1:0] bin_end;
  output reg sym_last;
  output wire busy;
  output reg late;

  // ==========================================================================
  // Mode geometry
  // ==========================================================================
  reg                    pay_q;
  reg                    rate_q;
  wire                   fast = pay_q & rate_q;
  wire [            8:0] sym_len = fast ? 9'd16 : 9'd64;
  wire [       LenW-1:0] chips = cfg_prf ? (fast ? 5'd4 : 5'd16) : (fast ? 5'd2 : 5'd8);
  wire                   hop_en = ~cfg_prf;
  wire [ NVU_SMPT_W-1:0] chips_ext = {{(NVU_SMPT_W - LenW) {1'b0}}, chips};

  // ==========================================================================
  // Scrambler, z_k = z_{k-14} ^ z_{k-15}
  // ==========================================================================
  // zseq[j] holds z_{k-15+j}, the state in bits 0 to 14 and the next 16 outputs above it
  reg  [      LfsrW-1:0] lfsr_q;
  wire [LfsrW+ChipW-1:0] zseq;
  wire [      ChipW-1:0] znext = zseq[LfsrW+:ChipW];
  reg  [      LfsrW-1:0] lfsr_adv;
  wire [      LfsrW-1:0] seed;

  genvar g;
  generate
    for (g = 0; g < LfsrW; g = g + 1) begin : g_zstate
      assign zseq[g] = lfsr_q[g];
    end
    for (g = LfsrW; g < LfsrW + ChipW; g = g + 1) begin : g_znext
      assign zseq[g] = zseq[g-14] ^ zseq[g-15];
    end
    for (g = 0; g < SeedW; g = g + 1) begin : g_seed
      assign seed[g+1] = (host_code[2*g+:2] == NVU_TERN_NEG);
    end
  endgenerate
  assign seed[0] = 1'b1;

  always @(*) begin
    case (chips)
      5'd2:    lfsr_adv = zseq[2+:LfsrW];
      5'd4:    lfsr_adv = zseq[4+:LfsrW];
      5'd8:    lfsr_adv = zseq[8+:LfsrW];
      default: lfsr_adv = zseq[16+:LfsrW];
    endcase
  end

  // ==========================================================================
  // Burst generator
  // ==========================================================================
  reg [NVU_DEM_SYMCNT_W-1:0] sym_left_q;
  reg gen_bin_q;
  reg [NVU_SMPT_W-1:0] sym_start_q;
  reg [NVU_SMPT_W-1:0] burst0_q;
  reg [ChipW-1:0] pattern_q;

  // Next descriptor and the two in use, A before B
  reg g_valid_q;
  reg [NVU_SMPT_W-1:0] g_start_q;
  reg [ChipW-1:0] g_pat_q;
  reg g_bin_q;
  reg g_last_q;
  reg a_valid_q;
  reg [NVU_SMPT_W-1:0] a_start_q;
  reg [ChipW-1:0] a_pat_q;
  reg a_bin_q;
  reg a_last_q;
  reg b_valid_q;
  reg [NVU_SMPT_W-1:0] b_start_q;
  reg [ChipW-1:0] b_pat_q;
  reg b_bin_q;
  reg b_last_q;

  // ==========================================================================
  // Slip as seen by the stream
  // ==========================================================================
  // Replayed words bring their slips again, so only a slip after the last one taken counts.
  // Once every symbol of a block is scheduled, a slip beyond the next block start is left
  // for the replay, which brings it again.
  reg [NVU_SMPT_W-1:0] slip_last_q;
  wire [NVU_SMPT_W-1:0] slip_time = {str_cyc, str_slip_lane};
  wire [NVU_SMPT_W-1:0] slip_ahead = slip_time - slip_last_q;
  wire [NVU_SMPT_W-1:0] slip_lead = sym_start_q - slip_time;
  wire slip_take = str_slip & ~slip_ahead[NVU_SMPT_W-1] & (|slip_ahead) &
      ((|sym_left_q) | ~slip_lead[NVU_SMPT_W-1]);
  wire [NVU_SMPT_W-1:0] slip_delta = (str_slip_dir == NVU_SLIP_SKIP) ? {NVU_SMPT_W{1'b1}} :
      {{(NVU_SMPT_W - 1) {1'b0}}, 1'b1};

  function automatic [NVU_SMPT_W-1:0] slipped;
    input [NVU_SMPT_W-1:0] when;
    input take;
    input [NVU_SMPT_W-1:0] at;
    input [NVU_SMPT_W-1:0] delta;
    reg [NVU_SMPT_W-1:0] rel;
    begin
      rel = when - at;
      slipped = (take && !rel[NVU_SMPT_W-1]) ? when + delta : when;
    end
  endfunction


  wire [NVU_SMPT_W-1:0] hop_ofs = (hop_en & znext[0]) ? chips_ext : {NVU_SMPT_W{1'b0}};
  wire [ChipW-1:0] chip_mask = (chips == 5'd16) ? {ChipW{1'b1}} : ((16'd1 << chips) - 16'd1);

  // ==========================================================================
  // Lane map for the reference cycle
  // ==========================================================================
  // The reference cycle runs two cycles behind the newest stream word, so every finger
  // offset from -16 to +15 samples finds its sample in the history.
  wire [NVU_CYC_W-1:0] ref_cyc = str_cyc - {{(NVU_CYC_W - 2) {1'b0}}, 2'd2};
  wire [NVU_SMPT_W-1:0] ref_time = {ref_cyc, 3'b000};

  wire [NVU_SMPT_W-1:0] a_ofs = a_start_q - ref_time;
  wire [NVU_SMPT_W-1:0] b_ofs = b_start_q - ref_time;
  wire [NVU_SMPT_W-1:0] a_end = a_start_q + chips_ext - 1'b1;
  wire [NVU_SMPT_W-1:0] b_end = b_start_q + chips_ext - 1'b1;
  wire [NVU_SMPT_W-1:0] a_end_rel = a_end - ref_time;
  wire [NVU_SMPT_W-1:0] b_end_rel = b_end - ref_time;
  wire a_ends = a_valid_q & (a_end_rel[NVU_SMPT_W-1] | (a_end_rel < 8));
  wire b_ends = b_valid_q & (b_end_rel[NVU_SMPT_W-1] | (b_end_rel < 8));
  wire a_starts = a_valid_q & ~a_ofs[NVU_SMPT_W-1] & (a_ofs < 8);
  wire b_starts = b_valid_q & ~b_ofs[NVU_SMPT_W-1] & (b_ofs < 8);
  wire a_missed = a_valid_q & a_ofs[NVU_SMPT_W-1] & a_end_rel[NVU_SMPT_W-1];

  wire [NVU_LANES-1:0] in_a;
  wire [NVU_LANES-1:0] in_b;
  wire [NVU_LANES-1:0] neg_a;
  wire [NVU_LANES-1:0] neg_b;
  generate
    for (g = 0; g < NVU_LANES; g = g + 1) begin : g_lane
      wire [NVU_SMPT_W-1:0] lane_time = {ref_cyc, g[NVU_LANE_W-1:0]};
      wire [NVU_SMPT_W-1:0] chip_a = lane_time - a_start_q;
      wire [NVU_SMPT_W-1:0] chip_b = lane_time - b_start_q;
      assign in_a[g]  = a_valid_q & (chip_a < chips_ext);
      assign in_b[g]  = b_valid_q & (chip_b < chips_ext);
      assign neg_a[g] = a_pat_q[chip_a[3:0]];
      assign neg_b[g] = b_pat_q[chip_b[3:0]];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_act  <= {NVU_LANES{1'b0}};
      lane_neg  <= {NVU_LANES{1'b0}};
      lane_bin  <= {NVU_LANES{1'b0}};
      bin_start <= 2'b00;
      bin_end   <= 2'b00;
      sym_last  <= 1'b0;
      late      <= 1'b0;
    end else if (flush) begin
      lane_act  <= {NVU_LANES{1'b0}};
      lane_neg  <= {NVU_LANES{1'b0}};
      lane_bin  <= {NVU_LANES{1'b0}};
      bin_start <= 2'b00;
      bin_end   <= 2'b00;
      sym_last  <= 1'b0;
      late      <= 1'b0;
    end else begin
      lane_act <= in_a | in_b;
      lane_neg <= (in_a & neg_a) | (in_b & neg_b);
      lane_bin <= (in_a & {NVU_LANES{a_bin_q}}) | (in_b & {NVU_LANES{b_bin_q}});
      bin_start <= {
        (a_starts & a_bin_q) | (b_starts & b_bin_q), (a_starts & ~a_bin_q) | (b_starts & ~b_bin_q)
      };
      bin_end <= {
        (a_ends & a_bin_q) | (b_ends & b_bin_q), (a_ends & ~a_bin_q) | (b_ends & ~b_bin_q)
      };
      sym_last <= (a_ends & a_bin_q & a_last_q) | (b_ends & b_bin_q & b_last_q);
      late <= a_missed;
    end
  end

  // ==========================================================================
  // Descriptor queue
  // ==========================================================================
  wire both_end = a_ends & b_ends;
  wire a_free = ~a_valid_q | a_ends;
  wire take_g = g_valid_q & (a_free | ~b_valid_q);
  wire gen_more = |sym_left_q;
  wire gen_step = gen_more & (~g_valid_q | take_g);

  assign busy = gen_more | g_valid_q | a_valid_q | b_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pay_q       <= 1'b0;
      rate_q      <= 1'b0;
      lfsr_q      <= {LfsrW{1'b0}};
      slip_last_q <= {NVU_SMPT_W{1'b0}};
      sym_left_q  <= {NVU_DEM_SYMCNT_W{1'b0}};
      gen_bin_q   <= 1'b0;
      sym_start_q <= {NVU_SMPT_W{1'b0}};
      burst0_q    <= {NVU_SMPT_W{1'b0}};
      pattern_q   <= {ChipW{1'b0}};
      g_valid_q   <= 1'b0;
      g_start_q   <= {NVU_SMPT_W{1'b0}};
      g_pat_q     <= {ChipW{1'b0}};
      g_bin_q     <= 1'b0;
      g_last_q    <= 1'b0;
      a_valid_q   <= 1'b0;
      a_start_q   <= {NVU_SMPT_W{1'b0}};
      a_pat_q     <= {ChipW{1'b0}};
      a_bin_q     <= 1'b0;
      a_last_q    <= 1'b0;
      b_valid_q   <= 1'b0;
      b_start_q   <= {NVU_SMPT_W{1'b0}};
      b_pat_q     <= {ChipW{1'b0}};
      b_bin_q     <= 1'b0;
      b_last_q    <= 1'b0;
    end else if (flush) begin
      pay_q      <= 1'b0;
      sym_left_q <= {NVU_DEM_SYMCNT_W{1'b0}};
      gen_bin_q  <= 1'b0;
      g_valid_q  <= 1'b0;
      a_valid_q  <= 1'b0;
      b_valid_q  <= 1'b0;
    end else if (start_phr) begin
      pay_q       <= 1'b0;
      rate_q      <= 1'b0;
      lfsr_q      <= seed;
      slip_last_q <= slip_from;
      sym_left_q  <= NVU_DEM_PHR_SYMS[NVU_DEM_SYMCNT_W-1:0];
      gen_bin_q   <= 1'b0;
      sym_start_q <= phr_time;
      g_valid_q   <= 1'b0;
      a_valid_q   <= 1'b0;
      b_valid_q   <= 1'b0;
    end else begin
      if (slip_take) slip_last_q <= slip_time;
      if (start_pay) begin
        pay_q      <= 1'b1;
        rate_q     <= pay_rate;
        sym_left_q <= pay_syms;
      end

      // Generator, bin 0 then bin 1 of every symbol
      if (gen_step) begin
        g_valid_q <= 1'b1;
        g_bin_q   <= gen_bin_q;
        g_last_q  <= (sym_left_q == 1);
        if (!gen_bin_q) begin
          g_start_q <= slipped(sym_start_q + hop_ofs, slip_take, slip_time, slip_delta);
          g_pat_q <= znext & chip_mask;
          burst0_q <= slipped(sym_start_q + hop_ofs, slip_take, slip_time, slip_delta);
          pattern_q <= znext & chip_mask;
          gen_bin_q <= 1'b1;
          sym_start_q <= slipped(sym_start_q, slip_take, slip_time, slip_delta);
        end else begin
          g_start_q <= slipped(
              burst0_q + {{(NVU_SMPT_W - 8) {1'b0}}, sym_len[8:1]}, slip_take, slip_time, slip_delta
          );
          g_pat_q <= pattern_q;
          gen_bin_q <= 1'b0;
          sym_left_q <= sym_left_q - 1'b1;
          lfsr_q <= lfsr_adv;
          sym_start_q <= slipped(
              sym_start_q + {{(NVU_SMPT_W - 9) {1'b0}}, sym_len}, slip_take, slip_time, slip_delta
          );
        end
      end else begin
        if (take_g) g_valid_q <= 1'b0;
        g_start_q   <= slipped(g_start_q, slip_take, slip_time, slip_delta);
        burst0_q    <= slipped(burst0_q, slip_take, slip_time, slip_delta);
        sym_start_q <= slipped(sym_start_q, slip_take, slip_time, slip_delta);
      end

      // Queue advance
      if (both_end) begin
        a_valid_q <= take_g;
        a_start_q <= slipped(g_start_q, slip_take, slip_time, slip_delta);
        a_pat_q   <= g_pat_q;
        a_bin_q   <= g_bin_q;
        a_last_q  <= g_last_q;
        b_valid_q <= 1'b0;
      end else if (a_free & b_valid_q) begin
        a_valid_q <= 1'b1;
        a_start_q <= slipped(b_start_q, slip_take, slip_time, slip_delta);
        a_pat_q   <= b_pat_q;
        a_bin_q   <= b_bin_q;
        a_last_q  <= b_last_q;
        b_valid_q <= take_g;
        b_start_q <= slipped(g_start_q, slip_take, slip_time, slip_delta);
        b_pat_q   <= g_pat_q;
        b_bin_q   <= g_bin_q;
        b_last_q  <= g_last_q;
      end else if (a_free) begin
        a_valid_q <= take_g;
        a_start_q <= slipped(g_start_q, slip_take, slip_time, slip_delta);
        a_pat_q   <= g_pat_q;
        a_bin_q   <= g_bin_q;
        a_last_q  <= g_last_q;
      end else begin
        a_start_q <= slipped(a_start_q, slip_take, slip_time, slip_delta);
        if (!b_valid_q) begin
          b_valid_q <= take_g;
          b_start_q <= slipped(g_start_q, slip_take, slip_time, slip_delta);
          b_pat_q   <= g_pat_q;
          b_bin_q   <= g_bin_q;
          b_last_q  <= g_last_q;
        end else begin
          b_start_q <= slipped(b_start_q, slip_take, slip_time, slip_delta);
        end
      end
    end
  end

endmodule
