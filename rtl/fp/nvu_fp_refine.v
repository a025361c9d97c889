// ============================================================================
// nvu_fp_refine.v : lobe tap, ratio and fraction
// ============================================================================
module nvu_fp_refine (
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
    energy_valid,
    energy_1,
    energy_sum,
    frac_valid,
    frac_neg,
    frac_u,
    path_found,
    path_pos,
    lobe_taps,
    amp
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
  input wire [NVU_FP_SPAN_W-1:0] span;
  output wire rotate;
  input wire [NVU_CHAINS*NVU_FP_MAG_W-1:0] head_mag;
  input wire [NVU_CHAINS*NVU_CIR_W-1:0] head_i;
  input wire [NVU_CHAINS*NVU_CIR_W-1:0] head_q;
  output wire energy_valid;
  output wire [NVU_FP_RATIO_W-1:0] energy_1;
  output wire [NVU_FP_RATIO_W-1:0] energy_sum;
  output reg frac_valid;
  output reg frac_neg;
  output reg [NVU_FP_TPL_W-1:0] frac_u;
  output reg path_found;
  output reg signed [NVU_FP_POS_W-1:0] path_pos;
  output wire [NVU_FP_TAPS_W-1:0] lobe_taps;
  output reg [NVU_FP_MAG_W-1:0] amp;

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
  reg signed [NVU_FP_V_W-1:0] v_q        [0:NVU_FP_LOBE_PARTS-1];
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
      for (v_chain = 0; v_chain < NVU_FP_LOBE_PARTS; v_chain = v_chain + 1) begin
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
  reg         [NVU_FP_RATIO_W-1:0] energy_1_q;
  reg signed  [NVU_FP_RATIO_W-1:0] energy_sum_q;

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

  assign energy_valid = term_valid_q;
  assign energy_1     = energy_1_q;
  assign energy_sum   = energy_sum_q;

  // ==========================================================================
  // Fraction table
  // ==========================================================================
  // One table port serves both span points, the lower one first. Each read
  // returns ratio points j and j + 1. The span is taken here, as late as
  // possible, to give the offset tracker time.
  localparam integer BIN_W = NVU_FP_SPAN_BIN_W;
  localparam integer SREST_W = NVU_FP_SPAN_REST_W;
  localparam integer POINT_W = NVU_FP_POINT_W;
  localparam integer QREST_W = NVU_FP_POINT_REST_W;
  localparam integer TPL_W = NVU_FP_TPL_W;
  localparam integer MIX_W = NVU_FP_MIX_W;
  localparam integer BLEND_W = NVU_FP_BLEND_W;
  localparam [QREST_W:0] POINT_STEP = 1 << QREST_W;
  localparam [SREST_W:0] SPAN_STEP = 1 << SREST_W;
  localparam [BLEND_W-1:0] BLEND_HALF = 1 << (NVU_FP_BLEND_SHIFT - 1);

  reg                          tpl_first_q;
  reg                          tpl_second_q;
  reg                          tpl_ready_q;
  reg  [            BIN_W-1:0] span_bin_q;
  reg  [          SREST_W-1:0] span_rest_q;
  reg  [          POINT_W-1:0] tpl_point_q;
  reg  [          QREST_W-1:0] tpl_rest_q;
  reg  [NVU_FP_TPL_PAIR_W-1:0] tpl_low_q;
  reg  [NVU_FP_TPL_PAIR_W-1:0] tpl_high_q;

  wire [    NVU_FP_TPL_AW-1:0] rom_index;
  wire [NVU_FP_TPL_PAIR_W-1:0] rom_value;

  assign rom_index = {{1'b0, span_bin_q} + {{BIN_W{1'b0}}, tpl_second_q}, tpl_point_q};

  nvu_fp_tpl_rom u_tpl_rom (
      .rom_index(rom_index),
      .rom_value(rom_value)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tpl_first_q  <= 1'b0;
      tpl_second_q <= 1'b0;
      tpl_ready_q  <= 1'b0;
      span_bin_q   <= {BIN_W{1'b0}};
      span_rest_q  <= {SREST_W{1'b0}};
      tpl_point_q  <= {POINT_W{1'b0}};
      tpl_rest_q   <= {QREST_W{1'b0}};
      tpl_low_q    <= {NVU_FP_TPL_PAIR_W{1'b0}};
      tpl_high_q   <= {NVU_FP_TPL_PAIR_W{1'b0}};
    end else begin
      tpl_first_q  <= div_done & ~flush;
      tpl_second_q <= tpl_first_q & ~flush;
      tpl_ready_q  <= tpl_second_q & ~flush;
      if (div_done) begin
        {span_bin_q, span_rest_q} <= span;
        {tpl_point_q, tpl_rest_q} <= div_quotient;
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
  // Between ratio points first, one span point per cycle, then between the
  // two span points with a single rounding
  function automatic [MIX_W-1:0] mix_points;
    input [NVU_FP_TPL_PAIR_W-1:0] pair;
    input [QREST_W-1:0] rest;
    reg [MIX_W-1:0] upper_weight;
    reg [MIX_W-1:0] lower_weight;
    begin
      upper_weight = {{(MIX_W - QREST_W) {1'b0}}, rest};
      lower_weight = {{(MIX_W - QREST_W - 1) {1'b0}}, POINT_STEP} - upper_weight;
      mix_points = lower_weight * {{(MIX_W - TPL_W) {1'b0}}, pair[TPL_W-1:0]} +
          upper_weight * {{(MIX_W - TPL_W) {1'b0}}, pair[NVU_FP_TPL_PAIR_W-1:TPL_W]};
    end
  endfunction

  reg                mix_valid_q;
  reg  [  MIX_W-1:0] mix_low_q;
  reg  [  MIX_W-1:0] mix_high_q;

  wire [BLEND_W-1:0] span_upper;
  wire [BLEND_W-1:0] span_lower;
  // The low bits fall below 1/1024 sample
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BLEND_W-1:0] blend;
  /* verilator lint_on UNUSEDSIGNAL */

  assign span_upper = {{(BLEND_W - SREST_W) {1'b0}}, span_rest_q};
  assign span_lower = {{(BLEND_W - SREST_W - 1) {1'b0}}, SPAN_STEP} - span_upper;
  assign blend = span_lower * {{(BLEND_W - MIX_W) {1'b0}}, mix_low_q} +
      span_upper * {{(BLEND_W - MIX_W) {1'b0}}, mix_high_q} + BLEND_HALF;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mix_valid_q <= 1'b0;
      mix_low_q   <= {MIX_W{1'b0}};
      mix_high_q  <= {MIX_W{1'b0}};
    end else begin
      mix_valid_q <= tpl_ready_q & ~flush;
      if (tpl_second_q) begin
        mix_low_q <= mix_points(tpl_low_q, tpl_rest_q);
      end
      if (tpl_ready_q) begin
        mix_high_q <= mix_points(tpl_high_q, tpl_rest_q);
      end
    end
  end

  // ==========================================================================
  // Results
  // ==========================================================================
  wire signed [NVU_FP_POS_W-1:0] lobe_pos;

  assign lobe_pos = base_q + $signed({{(NVU_FP_POS_W - NVU_FP_SLOT_W) {1'b0}}, lobe_slot_q});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frac_valid <= 1'b0;
      frac_neg   <= 1'b0;
      frac_u     <= {TPL_W{1'b0}};
      path_found <= 1'b0;
      path_pos   <= {NVU_FP_POS_W{1'b0}};
      amp        <= {NVU_FP_MAG_W{1'b0}};
    end else begin
      frac_valid <= mix_valid_q & ~flush;
      if (mix_valid_q) begin
        frac_neg   <= num_neg_q;
        frac_u     <= blend[BLEND_W-1:NVU_FP_BLEND_SHIFT];
        path_found <= found_q;
        path_pos   <= found_q ? lobe_pos : peak_pos_q;
        amp        <= found_q ? lobe_mag_q[sel_q*NVU_FP_MAG_W+:NVU_FP_MAG_W] : peak_mag_q;
      end
    end
  end

  // Scaled lobe taps for the phase difference, chain-major as in v_q
  genvar tap_index;

  generate
    for (tap_index = 0; tap_index < NVU_FP_LOBE_PARTS; tap_index = tap_index + 1) begin : g_taps
      assign lobe_taps[tap_index*NVU_FP_V_W+:NVU_FP_V_W] = v_q[tap_index];
    end
  endgenerate

endmodule
