// ============================================================================
// nvu_fp_refine.v : lobe tap, fraction and phase difference
// ============================================================================
module nvu_fp_refine #(
    parameter integer PDOA_EN = 1
) (
    clk,
    rst_n,
    flush,
    start,
    sel_chain,
    found,
    edge_slot,
    tap_base,
    peak_pos,
    peak_mag,
    span,
    rotate,
    head_mag,
    head_i,
    head_q,
    done,
    index,
    amp,
    pdoa
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_fp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire start;
  input wire sel_chain;
  input wire found;
  input wire [NVU_FP_SLOT_W-1:0] edge_slot;
  input signed [NVU_FP_POS_W-1:0] tap_base;
  input signed [NVU_FP_POS_W-1:0] peak_pos;
  input wire [NVU_FP_MAG_W-1:0] peak_mag;
  // The span bin takes the top four bits
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [NVU_FP_SPAN_W-1:0] span;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire rotate;
  input wire [NVU_CHAINS*NVU_FP_MAG_W-1:0] head_mag;
  input wire [NVU_CHAINS*NVU_CIR_W-1:0] head_i;
  input wire [NVU_CHAINS*NVU_CIR_W-1:0] head_q;
  output reg done;
  output reg [NVU_FP_INDEX_W-1:0] index;
  output reg [NVU_FP_MAG_W-1:0] amp;
  output reg [NVU_FP_ANGLE_W-1:0] pdoa;

  localparam integer CPLX_W = 2 * NVU_CIR_W;
  localparam integer PAIR_W = NVU_CHAINS * CPLX_W;

  // ==========================================================================
  // Job registers
  // ==========================================================================
  reg                            sel_q;
  reg                            found_q;
  reg        [NVU_FP_SLOT_W-1:0] edge_q;
  reg signed [ NVU_FP_POS_W-1:0] base_q;
  reg signed [ NVU_FP_POS_W-1:0] peak_pos_q;
  reg        [ NVU_FP_MAG_W-1:0] peak_mag_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_q      <= 1'b0;
      found_q    <= 1'b0;
      edge_q     <= {NVU_FP_SLOT_W{1'b0}};
      base_q     <= {NVU_FP_POS_W{1'b0}};
      peak_pos_q <= {NVU_FP_POS_W{1'b0}};
      peak_mag_q <= {NVU_FP_MAG_W{1'b0}};
    end else if (start) begin
      sel_q      <= sel_chain;
      found_q    <= found;
      edge_q     <= edge_slot;
      base_q     <= tap_base;
      peak_pos_q <= peak_pos;
      peak_mag_q <= peak_mag;
    end
  end

  // ==========================================================================
  // Window rotation
  // ==========================================================================
  reg  [NVU_FP_ROT_W-1:0] rot_cnt_q;
  reg                     rot_busy_q;
  wire                    rot_last;

  localparam integer ROT_LAST_I = NVU_FP_ROT_CYC - 1;
  localparam [NVU_FP_ROT_W-1:0] ROT_LAST = ROT_LAST_I[NVU_FP_ROT_W-1:0];
  localparam [NVU_FP_ROT_W-1:0] ROT_SLOTS = NVU_FP_WIN_TAPS[NVU_FP_ROT_W-1:0];

  assign rot_last = rot_busy_q && (rot_cnt_q == ROT_LAST);
  assign rotate   = rot_busy_q && (rot_cnt_q < ROT_SLOTS);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rot_busy_q <= 1'b0;
      rot_cnt_q  <= {NVU_FP_ROT_W{1'b0}};
    end else if (flush) begin
      rot_busy_q <= 1'b0;
      rot_cnt_q  <= {NVU_FP_ROT_W{1'b0}};
    end else if (start) begin
      rot_busy_q <= 1'b1;
      rot_cnt_q  <= {NVU_FP_ROT_W{1'b0}};
    end else if (rot_busy_q) begin
      rot_busy_q <= ~rot_last;
      rot_cnt_q  <= rot_cnt_q + 1'b1;
    end
  end

  // Slots past 31 read as zero
  wire [                 PAIR_W-1:0] head_cplx;
  wire [          NVU_FP_CMAG_W-1:0] head_comb_mag;
  wire [                 PAIR_W-1:0] cur_cplx;
  wire [NVU_CHAINS*NVU_FP_MAG_W-1:0] cur_mag;
  wire [          NVU_FP_CMAG_W-1:0] cur_comb_mag;

  assign head_cplx = {
    head_i[NVU_CIR_W+:NVU_CIR_W],
    head_q[NVU_CIR_W+:NVU_CIR_W],
    head_i[0+:NVU_CIR_W],
    head_q[0+:NVU_CIR_W]
  };
  assign cur_cplx = rotate ? head_cplx : {PAIR_W{1'b0}};
  assign cur_mag = rotate ? head_mag : {(NVU_CHAINS * NVU_FP_MAG_W) {1'b0}};
  assign head_comb_mag = {1'b0, head_mag[0+:NVU_FP_MAG_W]} +
      {1'b0, head_mag[NVU_FP_MAG_W+:NVU_FP_MAG_W]};
  assign cur_comb_mag = rotate ? head_comb_mag : {NVU_FP_CMAG_W{1'b0}};

  // ==========================================================================
  // Lobe search on the passing slots
  // ==========================================================================
  reg         [                 PAIR_W-1:0] hist1_cplx_q;
  reg         [                 PAIR_W-1:0] hist2_cplx_q;
  reg         [NVU_CHAINS*NVU_FP_MAG_W-1:0] hist1_mag_q;
  reg                                       decided_q;
  reg         [                 PAIR_W-1:0] lobe_minus_q;
  reg         [                 PAIR_W-1:0] lobe_zero_q;
  reg         [                 PAIR_W-1:0] lobe_plus_q;
  reg         [NVU_CHAINS*NVU_FP_MAG_W-1:0] lobe_mag_q;
  reg         [          NVU_FP_SLOT_W-1:0] lobe_slot_q;

  wire signed [             NVU_FP_ROT_W:0] rel;
  wire                                      rel_compare;
  wire                                      decide;
  wire        [          NVU_FP_CMAG_W-1:0] hist1_comb_mag;

  assign rel = $signed(
      {1'b0, rot_cnt_q}
  ) - $signed(
      {{(NVU_FP_ROT_W + 1 - NVU_FP_SLOT_W) {1'b0}}, edge_q}
  );
  assign hist1_comb_mag = {1'b0, hist1_mag_q[0+:NVU_FP_MAG_W]} +
      {1'b0, hist1_mag_q[NVU_FP_MAG_W+:NVU_FP_MAG_W]};
  localparam integer REACH_END_I = NVU_FP_LOBE_REACH + 1;
  localparam signed [NVU_FP_ROT_W:0] REACH = NVU_FP_LOBE_REACH[NVU_FP_ROT_W:0];
  localparam signed [NVU_FP_ROT_W:0] REACH_END = REACH_END_I[NVU_FP_ROT_W:0];
  localparam signed [NVU_FP_ROT_W:0] REL_ONE = 1;

  assign rel_compare = (rel >= REL_ONE) && (rel <= REACH) && (hist1_comb_mag >= cur_comb_mag);
  assign decide = rot_busy_q && ~decided_q && (rel_compare || (rel == REACH_END));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist1_cplx_q <= {PAIR_W{1'b0}};
      hist2_cplx_q <= {PAIR_W{1'b0}};
      hist1_mag_q  <= {(NVU_CHAINS * NVU_FP_MAG_W) {1'b0}};
      decided_q    <= 1'b0;
      lobe_minus_q <= {PAIR_W{1'b0}};
      lobe_zero_q  <= {PAIR_W{1'b0}};
      lobe_plus_q  <= {PAIR_W{1'b0}};
      lobe_mag_q   <= {(NVU_CHAINS * NVU_FP_MAG_W) {1'b0}};
      lobe_slot_q  <= {NVU_FP_SLOT_W{1'b0}};
    end else if (start) begin
      hist1_cplx_q <= {PAIR_W{1'b0}};
      hist2_cplx_q <= {PAIR_W{1'b0}};
      hist1_mag_q  <= {(NVU_CHAINS * NVU_FP_MAG_W) {1'b0}};
      decided_q    <= 1'b0;
    end else if (rot_busy_q) begin
      hist1_cplx_q <= cur_cplx;
      hist2_cplx_q <= hist1_cplx_q;
      hist1_mag_q  <= cur_mag;
      if (decide) begin
        decided_q    <= 1'b1;
        lobe_minus_q <= hist2_cplx_q;
        lobe_zero_q  <= hist1_cplx_q;
        lobe_plus_q  <= cur_cplx;
        lobe_mag_q   <= hist1_mag_q;
        lobe_slot_q  <= rot_cnt_q[NVU_FP_SLOT_W-1:0] - 1'b1;
      end
    end
  end

  // ==========================================================================
  // Scale shifts
  // ==========================================================================
  localparam integer SHIFT_BASE_I = NVU_FP_V_W - 2;
  localparam [NVU_FP_SHIFT_W-1:0] SHIFT_BASE = SHIFT_BASE_I[NVU_FP_SHIFT_W-1:0];

  function automatic [NVU_FP_SHIFT_W-1:0] scale_shift;
    input [NVU_FP_MAG_W-1:0] value;
    integer bit_index;
    begin
      scale_shift = {NVU_FP_SHIFT_W{1'b0}};
      for (bit_index = NVU_FP_V_W - 1; bit_index < NVU_FP_MAG_W; bit_index = bit_index + 1) begin
        if (value[bit_index]) begin
          scale_shift = bit_index[NVU_FP_SHIFT_W-1:0] - SHIFT_BASE;
        end
      end
    end
  endfunction

  function automatic [NVU_FP_V_W-1:0] scale_value;
    input [NVU_CIR_W-1:0] value;
    input [NVU_FP_SHIFT_W-1:0] shift;
    reg signed [NVU_CIR_W-1:0] shifted;
    begin
      shifted = $signed(value) >>> shift;
      if (shifted > $signed(24'sd32767)) begin
        scale_value = 16'h7FFF;
      end else if (shifted < $signed(-24'sd32768)) begin
        scale_value = 16'h8000;
      end else begin
        scale_value = shifted[NVU_FP_V_W-1:0];
      end
    end
  endfunction

  // A decision can fall in the last rotation cycle, so the lobe registers
  // are read one cycle later. One shift from the stronger chain keeps the
  // chains at their relative weight in the sums.
  reg                       lobe_ready_q;
  reg                       scl_valid_q;
  reg  [NVU_FP_SHIFT_W-1:0] shift_q;

  wire [  NVU_FP_MAG_W-1:0] lobe_mag_0;
  wire [  NVU_FP_MAG_W-1:0] lobe_mag_1;

  assign lobe_mag_0 = lobe_mag_q[0+:NVU_FP_MAG_W];
  assign lobe_mag_1 = lobe_mag_q[NVU_FP_MAG_W+:NVU_FP_MAG_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lobe_ready_q <= 1'b0;
      scl_valid_q  <= 1'b0;
      shift_q      <= {NVU_FP_SHIFT_W{1'b0}};
    end else begin
      lobe_ready_q <= rot_last & ~flush;
      scl_valid_q  <= lobe_ready_q & ~flush;
      if (lobe_ready_q) begin
        shift_q <= scale_shift((lobe_mag_0 >= lobe_mag_1) ? lobe_mag_0 : lobe_mag_1);
      end
    end
  end

  // ==========================================================================
  // Scaled taps
  // ==========================================================================
  // v_q[chain][tap][part], tap 0, 1, 2 for slots l - 1, l, l + 1, part 0 I
  reg                         vs_valid_q;
  reg signed [NVU_FP_V_W-1:0] v_q        [0:11];
  integer                     v_chain;
  integer                     v_tap;

  function automatic [NVU_CIR_W-1:0] lobe_part;
    input integer tap;
    input integer chain;
    input integer part;
    reg [CPLX_W-1:0] value;
    begin
      if (tap == 0) begin
        value = lobe_minus_q[chain*CPLX_W+:CPLX_W];
      end else if (tap == 1) begin
        value = lobe_zero_q[chain*CPLX_W+:CPLX_W];
      end else begin
        value = lobe_plus_q[chain*CPLX_W+:CPLX_W];
      end
      lobe_part = value[part*NVU_CIR_W+:NVU_CIR_W];
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vs_valid_q <= 1'b0;
      for (v_chain = 0; v_chain < 12; v_chain = v_chain + 1) begin
        v_q[v_chain] <= {NVU_FP_V_W{1'b0}};
      end
    end else begin
      vs_valid_q <= scl_valid_q & ~flush;
      if (scl_valid_q) begin
        for (v_chain = 0; v_chain < NVU_CHAINS; v_chain = v_chain + 1) begin
          for (v_tap = 0; v_tap < 3; v_tap = v_tap + 1) begin
            v_q[v_chain*6+v_tap*2]   <= scale_value(lobe_part(v_tap, v_chain, 1), shift_q);
            v_q[v_chain*6+v_tap*2+1] <= scale_value(lobe_part(v_tap, v_chain, 0), shift_q);
          end
        end
      end
    end
  end

  // ==========================================================================
  // Projection products
  // ==========================================================================
  // Each 16x16 product is taken as two 16x8 halves here and summed in the
  // next stage to keep the multiplier depth inside one cycle.
  localparam integer PRODS = 6 * NVU_CHAINS;

  reg                                 prod_valid_q;
  reg signed [NVU_FP_PROD_HALF_W-1:0] prod_hi_q    [0:PRODS-1];
  reg signed [NVU_FP_PROD_HALF_W+1:0] prod_lo_q    [0:PRODS-1];
  genvar prod_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prod_valid_q <= 1'b0;
    end else begin
      prod_valid_q <= vs_valid_q & ~flush;
    end
  end

  // Products 6c to 6c + 5 of chain c: I- I0, Q- Q0, I0 I0, Q0 Q0, I+ I0, Q+ Q0
  generate
    for (prod_index = 0; prod_index < PRODS; prod_index = prod_index + 1) begin : g_prod
      wire signed [NVU_FP_V_W-1:0] factor;
      wire signed [NVU_FP_V_W-1:0] centre;
      wire signed [           8:0] centre_lo;
      wire signed [           7:0] centre_hi;

      assign factor    = v_q[prod_index];
      assign centre    = v_q[(prod_index/6)*6+2+(prod_index%2)];
      assign centre_lo = $signed({1'b0, centre[7:0]});
      assign centre_hi = centre[NVU_FP_V_W-1:8];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          prod_hi_q[prod_index] <= {NVU_FP_PROD_HALF_W{1'b0}};
          prod_lo_q[prod_index] <= {(NVU_FP_PROD_HALF_W + 2) {1'b0}};
        end else if (vs_valid_q) begin
          prod_hi_q[prod_index] <= factor * centre_hi;
          prod_lo_q[prod_index] <= factor * centre_lo;
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Projections
  // ==========================================================================
  function automatic signed [NVU_FP_PROJ_W-1:0] join_product;
    input signed [NVU_FP_PROD_HALF_W-1:0] hi;
    input signed [NVU_FP_PROD_HALF_W+1:0] lo;
    begin
      join_product =
          ($signed({{(NVU_FP_PROJ_W - NVU_FP_PROD_HALF_W) {hi[NVU_FP_PROD_HALF_W-1]}}, hi}) <<< 8) +
          $signed({{(NVU_FP_PROJ_W - NVU_FP_PROD_HALF_W - 2) {lo[NVU_FP_PROD_HALF_W+1]}}, lo});
    end
  endfunction

  function automatic signed [NVU_FP_RATIO_W-1:0] widen;
    input signed [NVU_FP_PROJ_W-1:0] value;
    begin
      widen = {{(NVU_FP_RATIO_W - NVU_FP_PROJ_W) {value[NVU_FP_PROJ_W-1]}}, value};
    end
  endfunction

  reg                              proj_valid_q;
  reg signed  [NVU_FP_RATIO_W-1:0] proj_a_q     [0:NVU_CHAINS-1];
  reg signed  [NVU_FP_RATIO_W-1:0] proj_b_q     [0:NVU_CHAINS-1];
  reg signed  [NVU_FP_RATIO_W-1:0] proj_c_q     [0:NVU_CHAINS-1];
  integer                          proj_chain;

  wire signed [ NVU_FP_PROJ_W-1:0] part         [     0:PRODS-1];
  genvar part_index;

  generate
    for (part_index = 0; part_index < PRODS; part_index = part_index + 1) begin : g_part
      assign part[part_index] = join_product(prod_hi_q[part_index], prod_lo_q[part_index]);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      proj_valid_q <= 1'b0;
      for (proj_chain = 0; proj_chain < NVU_CHAINS; proj_chain = proj_chain + 1) begin
        proj_a_q[proj_chain] <= {NVU_FP_RATIO_W{1'b0}};
        proj_b_q[proj_chain] <= {NVU_FP_RATIO_W{1'b0}};
        proj_c_q[proj_chain] <= {NVU_FP_RATIO_W{1'b0}};
      end
    end else begin
      proj_valid_q <= prod_valid_q & ~flush;
      if (prod_valid_q) begin
        for (proj_chain = 0; proj_chain < NVU_CHAINS; proj_chain = proj_chain + 1) begin
          proj_a_q[proj_chain] <= widen(part[6*proj_chain]) + widen(part[6*proj_chain+1]);
          proj_b_q[proj_chain] <= widen(part[6*proj_chain+2]) + widen(part[6*proj_chain+3]);
          proj_c_q[proj_chain] <= widen(part[6*proj_chain+4]) + widen(part[6*proj_chain+5]);
        end
      end
    end
  end

  // ==========================================================================
  // Ratio terms
  // ==========================================================================
  reg                              term_valid_q;
  reg                              num_neg_q;
  reg         [NVU_FP_RATIO_W-1:0] num_abs_q;
  reg signed  [NVU_FP_RATIO_W-1:0] den_q;
  // Chain energies feed the referral, absent without PDoA
  /* verilator lint_off UNUSEDSIGNAL */
  reg         [NVU_FP_RATIO_W-1:0] energy_1_q;
  reg signed  [NVU_FP_RATIO_W-1:0] energy_sum_q;
  /* verilator lint_on UNUSEDSIGNAL */

  wire signed [NVU_FP_RATIO_W-1:0] sum_a;
  wire signed [NVU_FP_RATIO_W-1:0] sum_b;
  wire signed [NVU_FP_RATIO_W-1:0] sum_c;
  wire signed [NVU_FP_RATIO_W-1:0] num;

  assign sum_a = proj_a_q[0] + proj_a_q[1];
  assign sum_b = proj_b_q[0] + proj_b_q[1];
  assign sum_c = proj_c_q[0] + proj_c_q[1];
  assign num   = sum_c - sum_a;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      term_valid_q <= 1'b0;
      num_neg_q    <= 1'b0;
      num_abs_q    <= {NVU_FP_RATIO_W{1'b0}};
      den_q        <= {NVU_FP_RATIO_W{1'b0}};
      energy_1_q   <= {NVU_FP_RATIO_W{1'b0}};
      energy_sum_q <= {NVU_FP_RATIO_W{1'b0}};
    end else begin
      term_valid_q <= proj_valid_q & ~flush;
      if (proj_valid_q) begin
        num_neg_q    <= num[NVU_FP_RATIO_W-1];
        num_abs_q    <= num[NVU_FP_RATIO_W-1] ? -num : num;
        den_q        <= (sum_b <<< 1) - sum_a - sum_c;
        energy_1_q   <= proj_b_q[1];
        energy_sum_q <= sum_b;
      end
    end
  end

  // ==========================================================================
  // Ratio
  // ==========================================================================
  wire                  div_done;
  wire [NVU_FP_Q_W-1:0] div_quotient;

  nvu_fp_div u_div (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush   (flush),
      .start   (term_valid_q),
      .num_abs (num_abs_q),
      .den     (den_q),
      .done    (div_done),
      .quotient(div_quotient)
  );

  // ==========================================================================
  // Fraction table
  // ==========================================================================
  // One table port serves both points, the lower one first. The span is
  // taken here, as late as possible, to give the offset tracker time.
  reg  [              3:0] span_bin_q;
  reg                      tpl_first_q;
  reg                      tpl_second_q;
  reg                      tpl_ready_q;
  reg  [              5:0] tpl_point_q;
  reg  [              4:0] tpl_rest_q;
  reg  [ NVU_FP_TPL_W-1:0] tpl_low_q;
  reg  [ NVU_FP_TPL_W-1:0] tpl_high_q;

  wire [              5:0] tpl_next;
  wire [NVU_FP_TPL_AW-1:0] rom_index;
  wire [ NVU_FP_TPL_W-1:0] rom_value;

  assign tpl_next  = tpl_point_q[5] ? tpl_point_q : tpl_point_q + 6'd1;
  assign rom_index = {span_bin_q, tpl_second_q ? tpl_next : tpl_point_q};

  nvu_fp_tpl_rom u_tpl_rom (
      .rom_index(rom_index),
      .rom_value(rom_value)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tpl_first_q  <= 1'b0;
      tpl_second_q <= 1'b0;
      tpl_ready_q  <= 1'b0;
      span_bin_q   <= 4'd0;
      tpl_point_q  <= 6'd0;
      tpl_rest_q   <= 5'd0;
      tpl_low_q    <= {NVU_FP_TPL_W{1'b0}};
      tpl_high_q   <= {NVU_FP_TPL_W{1'b0}};
    end else begin
      tpl_first_q  <= div_done & ~flush;
      tpl_second_q <= tpl_first_q & ~flush;
      tpl_ready_q  <= tpl_second_q & ~flush;
      if (div_done) begin
        span_bin_q  <= span[NVU_FP_SPAN_W-1:NVU_FP_SPAN_W-4];
        tpl_point_q <= div_quotient[NVU_FP_Q_W-1:5];
        tpl_rest_q  <= div_quotient[4:0];
      end
      if (tpl_first_q) begin
        tpl_low_q <= rom_value;
      end
      if (tpl_second_q) begin
        tpl_high_q <= rom_value;
      end
    end
  end

  // ==========================================================================
  // Interpolated fraction
  // ==========================================================================
  wire [NVU_FP_TPL_W-1:0] tpl_step;
  // The low bits of the step product are dropped by the floor
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NVU_FP_TPL_W+4:0] tpl_scaled;
  /* verilator lint_on UNUSEDSIGNAL */

  assign tpl_step   = tpl_high_q - tpl_low_q;
  assign tpl_scaled = tpl_step * tpl_rest_q;

  reg                    frac_valid_q;
  // Bits [1:0] fall below the rounding to 1/128 sample
  /* verilator lint_off UNUSEDSIGNAL */
  reg [NVU_FP_TPL_W-1:0] frac_u_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frac_valid_q <= 1'b0;
      frac_u_q     <= {NVU_FP_TPL_W{1'b0}};
    end else begin
      frac_valid_q <= tpl_ready_q & ~flush;
      if (tpl_ready_q) begin
        frac_u_q <= tpl_low_q + tpl_scaled[NVU_FP_TPL_W+4:5];
      end
    end
  end

  // ==========================================================================
  // First path
  // ==========================================================================
  localparam integer SUM_W = NVU_FP_POS_W + NVU_FRAC_W + 1;
  localparam [7:0] FRAC_MAX = NVU_FP_FRAC_MAX[7:0];
  localparam signed [NVU_FP_FINE_W-1:0] FINE_MAX = NVU_FP_FRAC_MAX[NVU_FP_FINE_W-1:0];
  localparam signed [NVU_FP_FINE_W-1:0] FINE_HALF = 4;

  wire        [              7:0] frac_g;
  wire        [              6:0] frac_mag;
  wire signed [NVU_FP_FINE_W-1:0] frac_fine;
  wire signed [ NVU_FP_POS_W-1:0] lobe_pos;
  wire signed [ NVU_FP_POS_W-1:0] result_pos;
  wire signed [NVU_FP_FINE_W-1:0] result_fine;

  assign frac_g = ({1'b0, frac_u_q[NVU_FP_TPL_W-1:3]} + {7'd0, frac_u_q[2]});
  assign frac_mag = (num_neg_q || (frac_g <= FRAC_MAX)) ? frac_g[6:0] : FRAC_MAX[6:0];
  assign frac_fine = num_neg_q ? -$signed({2'b00, frac_u_q}) : $signed({2'b00, frac_u_q});
  assign lobe_pos = base_q + $signed({{(NVU_FP_POS_W - NVU_FP_SLOT_W) {1'b0}}, lobe_slot_q});
  assign result_pos = found_q ? lobe_pos : peak_pos_q;
  assign result_fine = found_q ? frac_fine : {NVU_FP_FINE_W{1'b0}};

  // Tap and fraction in 1/1024 sample to the index, rounded once
  function automatic [NVU_FP_INDEX_W-1:0] path_index;
    input signed [NVU_FP_POS_W-1:0] pos;
    input signed [NVU_FP_FINE_W-1:0] fine;
    reg signed [NVU_FP_FINE_W-1:0] rounded;
    reg signed [SUM_W-1:0] total;
    begin
      rounded = (fine + FINE_HALF) >>> 3;
      if (rounded > FINE_MAX) begin
        rounded = FINE_MAX;
      end
      total = $signed({pos, {NVU_FRAC_W{1'b0}}}) +
          $signed({{(SUM_W - NVU_FP_FINE_W) {rounded[NVU_FP_FINE_W-1]}}, rounded});
      if (total < 0) begin
        path_index = {NVU_FP_INDEX_W{1'b0}};
      end else if (total > 65535) begin
        path_index = {NVU_FP_INDEX_W{1'b1}};
      end else begin
        path_index = total[NVU_FP_INDEX_W-1:0];
      end
    end
  endfunction

  // Weight and direction feed the interpolation, absent without PDoA
  /* verilator lint_off UNUSEDSIGNAL */
  reg       path_valid_q;
  reg [6:0] weight_q;
  reg       toward_plus_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      path_valid_q  <= 1'b0;
      weight_q      <= 7'd0;
      toward_plus_q <= 1'b0;
      amp           <= {NVU_FP_MAG_W{1'b0}};
    end else begin
      path_valid_q <= frac_valid_q & ~flush;
      if (frac_valid_q) begin
        weight_q      <= frac_mag;
        toward_plus_q <= ~num_neg_q;
        amp           <= found_q ? lobe_mag_q[sel_q*NVU_FP_MAG_W+:NVU_FP_MAG_W] : peak_mag_q;
      end
    end
  end

  // ==========================================================================
  // Phase difference
  // ==========================================================================
  generate
    if (PDOA_EN != 0) begin : g_pdoa
      // Interpolation products, per chain I and Q of the lobe tap and neighbour
      reg                             ip_valid_q;
      reg signed  [   NVU_FP_Z_W-1:0] ip_near_q   [0:3];
      reg signed  [   NVU_FP_Z_W-1:0] ip_far_q    [0:3];
      wire signed [NVU_FP_WEIGHT_W:0] near_weight;
      wire signed [NVU_FP_WEIGHT_W:0] far_weight;
      integer                         part_no;

      assign near_weight = $signed(9'd128) - $signed({2'b00, weight_q});
      assign far_weight  = $signed({2'b00, weight_q});

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ip_valid_q <= 1'b0;
          for (part_no = 0; part_no < 4; part_no = part_no + 1) begin
            ip_near_q[part_no] <= {NVU_FP_Z_W{1'b0}};
            ip_far_q[part_no]  <= {NVU_FP_Z_W{1'b0}};
          end
        end else begin
          ip_valid_q <= path_valid_q & ~flush;
          if (path_valid_q) begin
            for (part_no = 0; part_no < 4; part_no = part_no + 1) begin
              ip_near_q[part_no] <= v_q[(part_no/2)*6+2+(part_no%2)] * near_weight;
              ip_far_q[part_no] <= v_q[(part_no/2)*6+(toward_plus_q ? 4 : 0)+(part_no%2)]
                  * far_weight;
            end
          end
        end
      end

      // CORDIC operands, chain 1 follows chain 0 by one cycle
      reg                               op_valid_q;
      reg                               op_second_q;
      reg signed  [NVU_FP_CORDIC_W-1:0] op_x_q      [0:1];
      reg signed  [NVU_FP_CORDIC_W-1:0] op_y_q      [0:1];
      wire signed [     NVU_FP_Z_W-1:0] z_sum       [0:3];
      genvar z_index;

      // The sums stay below 2^23, so the scaled value fits the CORDIC width
      wire signed [NVU_FP_CORDIC_W-1:0] z_scaled[0:3];

      for (z_index = 0; z_index < 4; z_index = z_index + 1) begin : g_z
        /* verilator lint_off UNUSEDSIGNAL */
        wire signed [NVU_FP_Z_W-1:0] z_shifted;
        /* verilator lint_on UNUSEDSIGNAL */

        assign z_sum[z_index]    = ip_near_q[z_index] + ip_far_q[z_index];
        assign z_shifted         = z_sum[z_index] >>> NVU_FP_Z_SHIFT;
        assign z_scaled[z_index] = z_shifted[NVU_FP_CORDIC_W-1:0];
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          op_valid_q  <= 1'b0;
          op_second_q <= 1'b0;
          op_x_q[0]   <= {NVU_FP_CORDIC_W{1'b0}};
          op_y_q[0]   <= {NVU_FP_CORDIC_W{1'b0}};
          op_x_q[1]   <= {NVU_FP_CORDIC_W{1'b0}};
          op_y_q[1]   <= {NVU_FP_CORDIC_W{1'b0}};
        end else begin
          op_valid_q  <= ip_valid_q & ~flush;
          op_second_q <= op_valid_q & ~flush;
          if (ip_valid_q) begin
            op_x_q[0] <= z_scaled[0];
            op_y_q[0] <= z_scaled[1];
            op_x_q[1] <= z_scaled[2];
            op_y_q[1] <= z_scaled[3];
          end
        end
      end

      wire                      angle_valid;
      wire [NVU_FP_ANGLE_W-1:0] angle;

      nvu_fp_cordic u_cordic (
          .clk      (clk),
          .rst_n    (rst_n),
          .flush    (flush),
          .in_valid (op_valid_q | op_second_q),
          .in_x     (op_second_q ? op_x_q[1] : op_x_q[0]),
          .in_y     (op_second_q ? op_y_q[1] : op_y_q[0]),
          .out_valid(angle_valid),
          .out_angle(angle)
      );

      // Chain 0 angle leaves first
      reg                      angle_second_q;
      reg [NVU_FP_ANGLE_W-1:0] angle_first_q;
      reg                      pdoa_valid_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          angle_second_q <= 1'b0;
          angle_first_q  <= {NVU_FP_ANGLE_W{1'b0}};
          pdoa_valid_q   <= 1'b0;
          pdoa           <= {NVU_FP_ANGLE_W{1'b0}};
        end else begin
          pdoa_valid_q <= 1'b0;
          if (flush) begin
            angle_second_q <= 1'b0;
          end else if (angle_valid) begin
            angle_second_q <= ~angle_second_q;
            if (angle_second_q) begin
              pdoa_valid_q <= 1'b1;
              pdoa         <= found_q ? (angle - angle_first_q) : {NVU_FP_ANGLE_W{1'b0}};
            end else begin
              angle_first_q <= angle;
            end
          end
        end
      end

      // Weight of chain 1 in the sums, from the lobe slot energies. It runs
      // beside the ratio and ends in the same cycle.
      reg  [NVU_FP_Q_W-1:0] chain_weight_q;
      wire                  weight_done;
      wire [NVU_FP_Q_W-1:0] weight_quotient;

      nvu_fp_div u_weight_div (
          .clk     (clk),
          .rst_n   (rst_n),
          .flush   (flush),
          .start   (term_valid_q),
          .num_abs (energy_1_q),
          .den     (energy_sum_q),
          .done    (weight_done),
          .quotient(weight_quotient)
      );

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          chain_weight_q <= {NVU_FP_Q_W{1'b0}};
        end else if (weight_done) begin
          chain_weight_q <= weight_quotient;
        end
      end

      // Path held for the referral
      reg signed [ NVU_FP_POS_W-1:0] path_pos_q;
      reg signed [NVU_FP_FINE_W-1:0] path_fine_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          path_pos_q  <= {NVU_FP_POS_W{1'b0}};
          path_fine_q <= {NVU_FP_FINE_W{1'b0}};
        end else if (frac_valid_q) begin
          path_pos_q  <= result_pos;
          path_fine_q <= result_fine;
        end
      end

      // Referral to antenna 0, w x PDOA / (13 x 2^16) in 1/1024 sample
      localparam integer SCALED_W = NVU_FP_REF_PROD_W + NVU_FP_REF_SCALE_W + 1;
      localparam signed [SCALED_W-1:0] REF_HALF = {
        {(SCALED_W - NVU_FP_REF_SHIFT) {1'b0}}, 1'b1, {(NVU_FP_REF_SHIFT - 1) {1'b0}}
      };

      reg                                 ref_prod_valid_q;
      reg signed  [NVU_FP_REF_PROD_W-1:0] ref_prod_q;
      reg                                 ref_valid_q;
      reg signed  [     NVU_FP_REF_W-1:0] ref_q;

      wire signed [         SCALED_W-1:0] ref_scaled;
      wire signed [         SCALED_W-1:0] ref_rounded;
      // Only the low bits of the shifted value can be set, R lies in -39 to 39
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [         SCALED_W-1:0] ref_shifted;
      /* verilator lint_on UNUSEDSIGNAL */
      wire signed [    NVU_FP_FINE_W-1:0] ref_fine;

      assign ref_scaled = ref_prod_q * $signed({1'b0, NVU_FP_REF_SCALE});
      assign ref_rounded = ref_scaled + REF_HALF;
      assign ref_shifted = ref_rounded >>> NVU_FP_REF_SHIFT;
      assign ref_fine = path_fine_q + $signed(
          {{(NVU_FP_FINE_W - NVU_FP_REF_W) {ref_q[NVU_FP_REF_W-1]}}, ref_q}
      );

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ref_prod_valid_q <= 1'b0;
          ref_prod_q       <= {NVU_FP_REF_PROD_W{1'b0}};
          ref_valid_q      <= 1'b0;
          ref_q            <= {NVU_FP_REF_W{1'b0}};
          done             <= 1'b0;
          index            <= {NVU_FP_INDEX_W{1'b0}};
        end else begin
          ref_prod_valid_q <= pdoa_valid_q & ~flush;
          ref_valid_q      <= ref_prod_valid_q & ~flush;
          done             <= ref_valid_q & ~flush;
          if (pdoa_valid_q) begin
            ref_prod_q <= $signed({1'b0, chain_weight_q}) * $signed(pdoa);
          end
          if (ref_prod_valid_q) begin
            ref_q <= ref_shifted[NVU_FP_REF_W-1:0];
          end
          if (ref_valid_q) begin
            index <= path_index(path_pos_q, ref_fine);
          end
        end
      end
    end else begin : g_no_pdoa
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          done  <= 1'b0;
          pdoa  <= {NVU_FP_ANGLE_W{1'b0}};
          index <= {NVU_FP_INDEX_W{1'b0}};
        end else begin
          done <= path_valid_q & ~flush;
          if (frac_valid_q) begin
            index <= path_index(result_pos, result_fine);
          end
        end
      end
    end
  endgenerate

endmodule
