// ============================================================================
// nvu_dem_rake.v : finger despreading and burst combining
// ============================================================================
module nvu_dem_rake (
    clk,
    rst_n,
    flush,
    str_valid,
    str_i,
    str_q,
    str_slips,
    finger_tap,
    finger_wi,
    finger_wq,
    set_valid,
    set_slips,
    set_wi,
    set_wq,
    lane_act,
    lane_neg,
    lane_bin,
    bin_start,
    bin_end,
    sym_last,
    sym_valid,
    sym_end,
    y0_re,
    y0_im,
    y1_re,
    y1_im
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_sfd_defs.vh"
  `include "nvu_dem_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer FINGERS = NVU_DEM_FINGERS;

  localparam integer F = FINGERS;
  localparam integer FMAX = NVU_DEM_FINGERS;
  localparam integer SmpW = NVU_SMP_W;
  localparam integer WinSmp = NVU_DEM_HIST_CYC * NVU_LANES;
  localparam integer PartW = NVU_DEM_PART_W;
  localparam integer ProdW = NVU_DEM_PROD_W;
  localparam integer YW = NVU_DEM_Y_W;
  localparam integer SlipsW = NVU_DEM_SLIPS_W;
  localparam integer WgtW = NVU_DEM_WGT_W;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire str_valid;
  input wire [NVU_LANES*SmpW-1:0] str_i;
  input wire [NVU_LANES*SmpW-1:0] str_q;
  input wire [SlipsW-1:0] str_slips;
  input wire [F*NVU_SFD_TAP_AW-1:0] finger_tap;
  input wire [F*NVU_DEM_WGT_W-1:0] finger_wi;
  input wire [F*NVU_DEM_WGT_W-1:0] finger_wq;
  input wire set_valid;
  input wire [SlipsW-1:0] set_slips;
  input wire [NVU_DEM_SETS*F*WgtW-1:0] set_wi;
  input wire [NVU_DEM_SETS*F*WgtW-1:0] set_wq;
  input wire [NVU_LANES-1:0] lane_act;
  input wire [NVU_LANES-1:0] lane_neg;
  input wire [NVU_LANES-1:0] lane_bin;
  input wire [1:0] bin_start;
  input wire [1:0] bin_end;
  input wire sym_last;
  output reg sym_valid;
  output reg sym_end;
  output reg signed [YW-1:0] y0_re;
  output reg signed [YW-1:0] y0_im;
  output reg signed [YW-1:0] y1_re;
  output reg signed [YW-1:0] y1_im;

  integer f;
  integer b;

  // ==========================================================================
  // Sample history
  // ==========================================================================
  // win_*[0] holds the oldest word, so window sample j is the sample at 8 (ref - 2) + j.
  reg [NVU_LANES*SmpW-1:0] win_i[0:NVU_DEM_HIST_CYC-1];
  reg [NVU_LANES*SmpW-1:0] win_q[0:NVU_DEM_HIST_CYC-1];
  integer h;

  always @(posedge clk) begin
    for (h = 0; h < NVU_DEM_HIST_CYC - 1; h = h + 1) begin
      win_i[h] <= win_i[h+1];
      win_q[h] <= win_q[h+1];
    end
    win_i[NVU_DEM_HIST_CYC-1] <= str_valid ? str_i : {NVU_LANES * SmpW{1'b0}};
    win_q[NVU_DEM_HIST_CYC-1] <= str_valid ? str_q : {NVU_LANES * SmpW{1'b0}};
  end

  // Slip counts of the three newest words, [0] the oldest, which is the reference word
  reg [SlipsW-1:0] slips_win[0:2];
  always @(posedge clk) begin
    slips_win[0] <= slips_win[1];
    slips_win[1] <= slips_win[2];
    slips_win[2] <= str_slips;
  end

  wire [WinSmp*SmpW-1:0] flat_i = {win_i[4], win_i[3], win_i[2], win_i[1], win_i[0]};
  wire [WinSmp*SmpW-1:0] flat_q = {win_q[4], win_q[3], win_q[2], win_q[1], win_q[0]};

  // ==========================================================================
  // Stage 1, finger slices
  // ==========================================================================
  reg [NVU_LANES*SmpW-1:0] slice_i_q[0:F-1];
  reg [NVU_LANES*SmpW-1:0] slice_q_q[0:F-1];
  reg [NVU_LANES-1:0] act1_q;
  reg [NVU_LANES-1:0] neg1_q;
  reg [NVU_LANES-1:0] bin1_q;
  reg [1:0] start1_q;
  reg [1:0] end1_q;
  reg last1_q;
  reg [SlipsW-1:0] slips1_q;
  genvar g;
  generate
    for (g = 0; g < F; g = g + 1) begin : g_slice
      wire [NVU_SFD_TAP_AW-1:0] tap = finger_tap[g*NVU_SFD_TAP_AW+:NVU_SFD_TAP_AW];
      always @(posedge clk) begin
        slice_i_q[g] <= flat_i[tap*SmpW+:NVU_LANES*SmpW];
        slice_q_q[g] <= flat_q[tap*SmpW+:NVU_LANES*SmpW];
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act1_q   <= {NVU_LANES{1'b0}};
      neg1_q   <= {NVU_LANES{1'b0}};
      bin1_q   <= {NVU_LANES{1'b0}};
      start1_q <= 2'b00;
      end1_q   <= 2'b00;
      last1_q  <= 1'b0;
      slips1_q <= {SlipsW{1'b0}};
    end else if (flush) begin
      act1_q   <= {NVU_LANES{1'b0}};
      start1_q <= 2'b00;
      end1_q   <= 2'b00;
      last1_q  <= 1'b0;
    end else begin
      act1_q   <= lane_act;
      neg1_q   <= lane_neg;
      bin1_q   <= lane_bin;
      start1_q <= bin_start;
      end1_q   <= bin_end;
      last1_q  <= sym_last;
      slips1_q <= slips_win[0];
    end
  end

  // ==========================================================================
  // Stage 2, chip sums per finger and bin
  // ==========================================================================
  reg signed [PartW-1:0] part_i_q[0:2*F-1];
  reg signed [PartW-1:0] part_q_q[0:2*F-1];
  reg [1:0] start2_q;
  reg [1:0] end2_q;
  reg last2_q;
  reg [SlipsW-1:0] slips2_q;

  generate
    for (g = 0; g < 2 * F; g = g + 1) begin : g_part
      wire signed [PartW-1:0] term_i[0:NVU_LANES-1];
      wire signed [PartW-1:0] term_q[0:NVU_LANES-1];
      genvar l;
      for (l = 0; l < NVU_LANES; l = l + 1) begin : g_lane
        wire signed [SmpW-1:0] smp_i = slice_i_q[g/2][l*SmpW+:SmpW];
        wire signed [SmpW-1:0] smp_q = slice_q_q[g/2][l*SmpW+:SmpW];
        wire signed [PartW-1:0] ext_i = {{(PartW - SmpW) {smp_i[SmpW-1]}}, smp_i};
        wire signed [PartW-1:0] ext_q = {{(PartW - SmpW) {smp_q[SmpW-1]}}, smp_q};
        wire take = act1_q[l] & (bin1_q[l] == g[0]);
        assign term_i[l] = !take ? {PartW{1'b0}} : neg1_q[l] ? -ext_i : ext_i;
        assign term_q[l] = !take ? {PartW{1'b0}} : neg1_q[l] ? -ext_q : ext_q;
      end
      always @(posedge clk) begin
        part_i_q[g] <= ((term_i[0] + term_i[1]) + (term_i[2] + term_i[3])) +
            ((term_i[4] + term_i[5]) + (term_i[6] + term_i[7]));
        part_q_q[g] <= ((term_q[0] + term_q[1]) + (term_q[2] + term_q[3])) +
            ((term_q[4] + term_q[5]) + (term_q[6] + term_q[7]));
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start2_q <= 2'b00;
      end2_q   <= 2'b00;
      last2_q  <= 1'b0;
      slips2_q <= {SlipsW{1'b0}};
    end else if (flush) begin
      start2_q <= 2'b00;
      end2_q   <= 2'b00;
      last2_q  <= 1'b0;
    end else begin
      start2_q <= start1_q;
      end2_q   <= end1_q;
      last2_q  <= last1_q;
      slips2_q <= slips1_q;
    end
  end

  // ==========================================================================
  // Stage 3, burst accumulation
  // ==========================================================================
  // A symbol closes with its bin-1 burst. The bin-0 burst of the next symbol can close in
  // the same cycle at 27.2 Mb/s, so the symbol takes the bin-0 sum held before this edge.
  reg signed [PartW-1:0] acc_i_q[0:2*F-1];
  reg signed [PartW-1:0] acc_q_q[0:2*F-1];
  reg signed [PartW-1:0] hold_i_q[0:F-1];
  reg signed [PartW-1:0] hold_q_q[0:F-1];
  reg signed [PartW-1:0] s0_i_q[0:F-1];
  reg signed [PartW-1:0] s0_q_q[0:F-1];
  reg signed [PartW-1:0] s1_i_q[0:F-1];
  reg signed [PartW-1:0] s1_q_q[0:F-1];
  reg signed [PartW-1:0] burst_i[0:2*F-1];
  reg signed [PartW-1:0] burst_q[0:2*F-1];
  reg sym3_q;
  reg last3_q;

  // Weight set of the symbol, chosen as it closes by its slip count against that of the sets
  reg [SlipsW-1:0] pend_slips_q;
  reg [WgtW-1:0] wsel_i_q[0:F-1];
  reg [WgtW-1:0] wsel_q_q[0:F-1];
  wire [SlipsW-1:0] sym_slips = start2_q[1] ? slips2_q : pend_slips_q;
  wire [SlipsW-1:0] slips_ahead = sym_slips - set_slips;
  wire [1:0] set_pick = !set_valid ? 2'd3 : (slips_ahead == 2'd1) ? 2'd2 :
      (slips_ahead == 2'd3) ? 2'd0 : 2'd1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pend_slips_q <= {SlipsW{1'b0}};
    else if (start2_q[1]) pend_slips_q <= slips2_q;
  end

  always @(posedge clk) begin
    if (end2_q[1]) begin
      for (f = 0; f < F; f = f + 1) begin
        case (set_pick)
          2'd0: begin
            wsel_i_q[f] <= set_wi[f*WgtW+:WgtW];
            wsel_q_q[f] <= set_wq[f*WgtW+:WgtW];
          end
          2'd1: begin
            wsel_i_q[f] <= set_wi[(F+f)*WgtW+:WgtW];
            wsel_q_q[f] <= set_wq[(F+f)*WgtW+:WgtW];
          end
          2'd2: begin
            wsel_i_q[f] <= set_wi[(2*F+f)*WgtW+:WgtW];
            wsel_q_q[f] <= set_wq[(2*F+f)*WgtW+:WgtW];
          end
          default: begin
            wsel_i_q[f] <= finger_wi[f*WgtW+:WgtW];
            wsel_q_q[f] <= finger_wq[f*WgtW+:WgtW];
          end
        endcase
      end
    end
  end

  always @(*) begin
    for (f = 0; f < F; f = f + 1) begin
      for (b = 0; b < 2; b = b + 1) begin
        burst_i[2*f+b] = (start2_q[b] ? {PartW{1'b0}} : acc_i_q[2*f+b]) + part_i_q[2*f+b];
        burst_q[2*f+b] = (start2_q[b] ? {PartW{1'b0}} : acc_q_q[2*f+b]) + part_q_q[2*f+b];
      end
    end
  end

  always @(posedge clk) begin
    for (f = 0; f < F; f = f + 1) begin
      for (b = 0; b < 2; b = b + 1) begin
        acc_i_q[2*f+b] <= burst_i[2*f+b];
        acc_q_q[2*f+b] <= burst_q[2*f+b];
      end
      if (end2_q[0]) begin
        hold_i_q[f] <= burst_i[2*f];
        hold_q_q[f] <= burst_q[2*f];
      end
      if (end2_q[1]) begin
        s0_i_q[f] <= hold_i_q[f];
        s0_q_q[f] <= hold_q_q[f];
        s1_i_q[f] <= burst_i[2*f+1];
        s1_q_q[f] <= burst_q[2*f+1];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym3_q  <= 1'b0;
      last3_q <= 1'b0;
    end else if (flush) begin
      sym3_q  <= 1'b0;
      last3_q <= 1'b0;
    end else begin
      sym3_q  <= end2_q[1];
      last3_q <= end2_q[1] & last2_q;
    end
  end

  // ==========================================================================
  // Stage 4, weighting by the conjugate weights of the symbol
  // ==========================================================================
  reg signed [ProdW-1:0] re0_q[0:2*F-1];
  reg signed [ProdW-1:0] im0_q[0:2*F-1];
  reg signed [ProdW-1:0] re1_q[0:2*F-1];
  reg signed [ProdW-1:0] im1_q[0:2*F-1];
  reg sym4_q;
  reg last4_q;

  generate
    for (g = 0; g < F; g = g + 1) begin : g_weight
      wire signed [WgtW-1:0] wi = wsel_i_q[g];
      wire signed [WgtW-1:0] wq = wsel_q_q[g];
      always @(posedge clk) begin
        re0_q[2*g]   <= s0_i_q[g] * wi;
        re0_q[2*g+1] <= s0_q_q[g] * wq;
        im0_q[2*g]   <= s0_q_q[g] * wi;
        im0_q[2*g+1] <= s0_i_q[g] * wq;
        re1_q[2*g]   <= s1_i_q[g] * wi;
        re1_q[2*g+1] <= s1_q_q[g] * wq;
        im1_q[2*g]   <= s1_q_q[g] * wi;
        im1_q[2*g+1] <= s1_i_q[g] * wq;
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym4_q  <= 1'b0;
      last4_q <= 1'b0;
    end else if (flush) begin
      sym4_q  <= 1'b0;
      last4_q <= 1'b0;
    end else begin
      sym4_q  <= sym3_q;
      last4_q <= last3_q;
    end
  end

  // ==========================================================================
  // Stage 5, finger sums
  // ==========================================================================
  reg signed [YW-1:0] acc0_re;
  reg signed [YW-1:0] acc0_im;
  reg signed [YW-1:0] acc1_re;
  reg signed [YW-1:0] acc1_im;

  function automatic signed [YW-1:0] ext;
    input signed [ProdW-1:0] value;
    begin
      ext = {{(YW - ProdW) {value[ProdW-1]}}, value};
    end
  endfunction

  // Products of fingers missing from a reduced build are zero
  wire signed [YW-1:0] re0_x[0:2*FMAX-1];
  wire signed [YW-1:0] im0_x[0:2*FMAX-1];
  wire signed [YW-1:0] re1_x[0:2*FMAX-1];
  wire signed [YW-1:0] im1_x[0:2*FMAX-1];

  generate
    for (g = 0; g < 2 * FMAX; g = g + 1) begin : g_prod
      if (g < 2 * F) begin : g_live
        assign re0_x[g] = ext(re0_q[g]);
        assign im0_x[g] = ext(im0_q[g]);
        assign re1_x[g] = ext(re1_q[g]);
        assign im1_x[g] = ext(im1_q[g]);
      end else begin : g_none
        assign re0_x[g] = {YW{1'b0}};
        assign im0_x[g] = {YW{1'b0}};
        assign re1_x[g] = {YW{1'b0}};
        assign im1_x[g] = {YW{1'b0}};
      end
    end
  endgenerate

  // Four fingers, two products each, summed as a balanced tree
  always @(*) begin
    acc0_re = ((re0_x[0] + re0_x[1]) + (re0_x[2] + re0_x[3])) +
        ((re0_x[4] + re0_x[5]) + (re0_x[6] + re0_x[7]));
    acc0_im = ((im0_x[0] - im0_x[1]) + (im0_x[2] - im0_x[3])) +
        ((im0_x[4] - im0_x[5]) + (im0_x[6] - im0_x[7]));
    acc1_re = ((re1_x[0] + re1_x[1]) + (re1_x[2] + re1_x[3])) +
        ((re1_x[4] + re1_x[5]) + (re1_x[6] + re1_x[7]));
    acc1_im = ((im1_x[0] - im1_x[1]) + (im1_x[2] - im1_x[3])) +
        ((im1_x[4] - im1_x[5]) + (im1_x[6] - im1_x[7]));
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_valid <= 1'b0;
      sym_end   <= 1'b0;
      y0_re     <= {YW{1'b0}};
      y0_im     <= {YW{1'b0}};
      y1_re     <= {YW{1'b0}};
      y1_im     <= {YW{1'b0}};
    end else if (flush) begin
      sym_valid <= 1'b0;
      sym_end   <= 1'b0;
    end else begin
      sym_valid <= sym4_q;
      sym_end   <= last4_q;
      if (sym4_q) begin
        y0_re <= acc0_re;
        y0_im <= acc0_im;
        y1_re <= acc1_re;
        y1_im <= acc1_im;
      end
    end
  end

endmodule
