// ============================================================================
// nvu_fp_refer.v : PDoA, chain weight and referral to antenna 0
// ============================================================================
module nvu_fp_refer (
    clk,
    rst_n,
    flush,
    carrier,
    energy_valid,
    energy_1,
    energy_sum,
    frac_valid,
    frac_neg,
    frac_u,
    path_found,
    path_pos,
    lobe_taps,
    done,
    index,
    pdoa
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_fp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire [NVU_FP_CARRIER_W-1:0] carrier;
  input wire energy_valid;
  input wire [NVU_FP_RATIO_W-1:0] energy_1;
  input wire [NVU_FP_RATIO_W-1:0] energy_sum;
  input wire frac_valid;
  input wire frac_neg;
  input wire [NVU_FP_TPL_W-1:0] frac_u;
  input wire path_found;
  input signed [NVU_FP_POS_W-1:0] path_pos;
  wire signed [NVU_FP_POS_W-1:0] path_pos;
  input wire [NVU_FP_TAPS_W-1:0] lobe_taps;
  output reg done;
  output reg [NVU_FP_INDEX_W-1:0] index;
  output reg [NVU_FP_ANGLE_W-1:0] pdoa;

  // ==========================================================================
  // Path and interpolation step
  // ==========================================================================
  localparam integer STEP_W = NVU_FP_WEIGHT_W - 1;
  localparam [NVU_FP_TPL_W-1:0] STEP_HALF = 4;

  // The low bits fall below 1/128 sample
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [ NVU_FP_TPL_W-1:0] step_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [NVU_FP_FINE_W-1:0] frac_signed;

  assign step_sum    = frac_u + STEP_HALF;
  assign frac_signed = frac_neg ? -$signed({2'b00, frac_u}) : $signed({2'b00, frac_u});

  reg                            path_valid_q;
  reg                            found_q;
  reg        [       STEP_W-1:0] step_q;
  reg                            toward_plus_q;
  reg signed [ NVU_FP_POS_W-1:0] pos_q;
  reg signed [NVU_FP_FINE_W-1:0] fine_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      path_valid_q  <= 1'b0;
      found_q       <= 1'b0;
      step_q        <= {STEP_W{1'b0}};
      toward_plus_q <= 1'b0;
      pos_q         <= {NVU_FP_POS_W{1'b0}};
      fine_q        <= {NVU_FP_FINE_W{1'b0}};
    end else begin
      path_valid_q <= frac_valid & ~flush;
      if (frac_valid) begin
        found_q       <= path_found;
        step_q        <= step_sum[NVU_FP_TPL_W-1:3];
        toward_plus_q <= ~frac_neg;
        pos_q         <= path_pos;
        fine_q        <= path_found ? frac_signed : {NVU_FP_FINE_W{1'b0}};
      end
    end
  end

  // ==========================================================================
  // Amplitude interpolation
  // ==========================================================================
  // Products per chain, I and Q of the lobe slot and of its neighbour
  function automatic signed [NVU_FP_V_W-1:0] lobe_tap;
    input integer part;
    begin
      lobe_tap = lobe_taps[part*NVU_FP_V_W+:NVU_FP_V_W];
    end
  endfunction

  reg                             ip_valid_q;
  reg signed  [   NVU_FP_Z_W-1:0] ip_near_q   [0:3];
  reg signed  [   NVU_FP_Z_W-1:0] ip_far_q    [0:3];
  wire signed [NVU_FP_WEIGHT_W:0] near_weight;
  wire signed [NVU_FP_WEIGHT_W:0] far_weight;
  integer                         part_no;

  assign near_weight = $signed(9'd128) - $signed({2'b00, step_q});
  assign far_weight  = $signed({2'b00, step_q});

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
          ip_near_q[part_no] <= lobe_tap((part_no / 2) * 6 + 2 + (part_no % 2)) * near_weight;
          ip_far_q[part_no] <= lobe_tap(
              (part_no / 2) * 6 + (toward_plus_q ? 4 : 0) + (part_no % 2)
          ) * far_weight;
        end
      end
    end
  end

  // ==========================================================================
  // CORDIC operands
  // ==========================================================================
  // Chain 1 follows chain 0 by one cycle. The sums stay below 2^23, so the
  // scaled value fits the CORDIC width.
  reg                               op_valid_q;
  reg                               op_second_q;
  reg signed  [NVU_FP_CORDIC_W-1:0] op_x_q      [0:1];
  reg signed  [NVU_FP_CORDIC_W-1:0] op_y_q      [0:1];
  wire signed [     NVU_FP_Z_W-1:0] z_sum       [0:3];
  wire signed [NVU_FP_CORDIC_W-1:0] z_scaled    [0:3];
  genvar z_index;

  generate
    for (z_index = 0; z_index < 4; z_index = z_index + 1) begin : g_z
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [NVU_FP_Z_W-1:0] z_shifted;
      /* verilator lint_on UNUSEDSIGNAL */

      assign z_sum[z_index]    = ip_near_q[z_index] + ip_far_q[z_index];
      assign z_shifted         = z_sum[z_index] >>> NVU_FP_Z_SHIFT;
      assign z_scaled[z_index] = z_shifted[NVU_FP_CORDIC_W-1:0];
    end
  endgenerate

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

  // ==========================================================================
  // Phase difference
  // ==========================================================================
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

  // ==========================================================================
  // Chain weight
  // ==========================================================================
  // Weight of chain 1 in the sums, from the lobe slot energies. It runs
  // beside the ratio and ends in the same cycle.
  reg  [NVU_FP_Q_W-1:0] chain_weight_q;
  wire                  weight_done;
  wire [NVU_FP_Q_W-1:0] weight_quotient;

  nvu_fp_div u_weight_div (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush   (flush),
      .start   (energy_valid),
      .num_abs (energy_1),
      .den     (energy_sum),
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

  // ==========================================================================
  // Referral to antenna 0
  // ==========================================================================
  // w x PDOA x G / 2^32 in 1/1024 sample, G from the programmed carrier
  localparam integer SCALED_W = NVU_FP_REF_PROD_W + NVU_FP_CARRIER_W + 1;
  localparam integer SUM_W = NVU_FP_POS_W + NVU_FP_FINE_BITS + 1;
  localparam signed [SCALED_W-1:0] REF_HALF = {
    {(SCALED_W - NVU_FP_REF_SHIFT) {1'b0}}, 1'b1, {(NVU_FP_REF_SHIFT - 1) {1'b0}}
  };
  localparam signed [SUM_W-1:0] INDEX_MAX = {
    {(SUM_W - NVU_FP_INDEX_W) {1'b0}}, {NVU_FP_INDEX_W{1'b1}}
  };

  reg                                 ref_prod_valid_q;
  reg signed  [NVU_FP_REF_PROD_W-1:0] ref_prod_q;
  reg                                 ref_valid_q;
  reg signed  [     NVU_FP_REF_W-1:0] ref_q;

  wire signed [         SCALED_W-1:0] ref_scaled;
  wire signed [         SCALED_W-1:0] ref_rounded;
  // Only the low bits of the shifted value can be set, R lies in -135 to 134
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [         SCALED_W-1:0] ref_shifted;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [    NVU_FP_FINE_W-1:0] ref_fine;
  wire signed [            SUM_W-1:0] total;

  assign ref_scaled = ref_prod_q * $signed({1'b0, carrier});
  assign ref_rounded = ref_scaled + REF_HALF;
  assign ref_shifted = ref_rounded >>> NVU_FP_REF_SHIFT;
  assign ref_fine = fine_q + $signed(
      {{(NVU_FP_FINE_W - NVU_FP_REF_W) {ref_q[NVU_FP_REF_W-1]}}, ref_q}
  );
  assign total = $signed(
      {pos_q, {NVU_FP_FINE_BITS{1'b0}}}
  ) + $signed(
      {{(SUM_W - NVU_FP_FINE_W) {ref_fine[NVU_FP_FINE_W-1]}}, ref_fine}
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
        if (total < 0) begin
          index <= {NVU_FP_INDEX_W{1'b0}};
        end else if (total > INDEX_MAX) begin
          index <= {NVU_FP_INDEX_W{1'b1}};
        end else begin
          index <= total[NVU_FP_INDEX_W-1:0];
        end
      end
    end
  end

endmodule
