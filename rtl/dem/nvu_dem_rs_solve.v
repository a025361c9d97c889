// ============================================================================
// nvu_dem_rs_solve.v : RS error locator, Chien search and Forney
// ============================================================================
module nvu_dem_rs_solve (
    clk,
    rst_n,
    dem_clear,
    solve_start,
    solve_syn,
    solve_n,
    solve_ack,
    solve_busy,
    solve_done,
    solve_fail,
    solve_nerr,
    solve_pos,
    solve_val
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_code_defs.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "nvu_gf_func.vh"
  `include "nvu_gf_inv.vh"

  localparam integer GW = NVU_GF_W;
  localparam integer NL = NVU_RS_LAMBDA;
  localparam integer NO = NVU_RS_OMEGA;
  localparam integer NT = NVU_RS_T + 1;
  localparam integer NP = NVU_RS_PAR;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;
  input wire dem_clear;
  input wire solve_start;
  input wire [NP*GW-1:0] solve_syn;
  input wire [NVU_RS_POS_W-1:0] solve_n;
  input wire solve_ack;
  output wire solve_busy;
  output wire solve_done;
  output reg solve_fail;
  output reg [NVU_RS_NERR_W-1:0] solve_nerr;
  output reg [NVU_RS_T*NVU_RS_POS_W-1:0] solve_pos;
  output reg [NVU_RS_T*GW-1:0] solve_val;

  localparam integer ST_W = 3;
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_DELTA = 3'd1;
  localparam [2:0] ST_UPDATE = 3'd2;
  localparam [2:0] ST_OMEGA = 3'd3;
  localparam [2:0] ST_CHIEN = 3'd4;
  localparam [2:0] ST_DRAIN = 3'd5;
  localparam [2:0] ST_DONE = 3'd6;

  localparam integer ITER_W = 3;
  localparam integer LEN_W = 4;
  localparam integer DRAIN_W = 2;

  // alpha^i as a field element
  function automatic [GW-1:0] alpha_pow;
    input integer power;
    reg [GW-1:0] value;
    integer i;
    begin
      value = 6'd1;
      for (i = 0; i < power; i = i + 1) begin
        value = gf_mul(value, 6'd2);
      end
      alpha_pow = value;
    end
  endfunction

  reg [ST_W-1:0] state_q;
  reg [NP*GW-1:0] syn_q;
  reg [NVU_RS_POS_W-1:0] n_q;

  // ==========================================================================
  // Berlekamp-Massey without inversion
  // ==========================================================================
  // win_q[i] holds S_(r+1-i) for iteration r, and rest_q the syndromes still to enter
  reg [NL*GW-1:0] lambda_q;
  reg [(NL-1)*GW-1:0] prev_q;
  reg [NL*GW-1:0] win_q;
  reg [(NP-1)*GW-1:0] rest_q;
  reg [GW-1:0] gamma_q;
  reg [GW-1:0] delta_q;
  reg [LEN_W-1:0] len_q;
  reg [ITER_W-1:0] iter_q;

  reg [GW-1:0] delta;
  reg [NL*GW-1:0] lambda_next;
  reg [NL*GW-1:0] prev_shift;
  integer i;

  always @(*) begin
    delta = {GW{1'b0}};
    for (i = 0; i < NL; i = i + 1) begin
      delta = delta ^ gf_mul(lambda_q[i*GW+:GW], win_q[i*GW+:GW]);
    end
  end

  always @(*) begin
    prev_shift = {prev_q, {GW{1'b0}}};
    for (i = 0; i < NL; i = i + 1) begin
      lambda_next[i*GW+:GW] = gf_mul(gamma_q, lambda_q[i*GW+:GW]) ^
          gf_mul(delta_q, prev_shift[i*GW+:GW]);
    end
  end

  wire [LEN_W-1:0] iter_ext = {{(LEN_W - ITER_W) {1'b0}}, iter_q};
  wire grow = (delta_q != {GW{1'b0}}) && ({len_q, 1'b0} <= {1'b0, iter_ext});

  // ==========================================================================
  // Evaluator and Chien start terms
  // ==========================================================================
  reg [NO*GW-1:0] omega;
  integer j;

  always @(*) begin
    for (i = 0; i < NO; i = i + 1) begin
      omega[i*GW+:GW] = {GW{1'b0}};
      for (j = 0; j <= i; j = j + 1) begin
        omega[i*GW+:GW] = omega[i*GW+:GW] ^ gf_mul(syn_q[(i-j)*GW+:GW], lambda_q[j*GW+:GW]);
      end
    end
  end

  // The search covers the n positions of the shortened block only. Step s tests position
  // n - 1 - s at X^-1 = beta alpha^s with beta = alpha^(64 - n), so term i starts at beta^i.
  reg [NT*GW-1:0] beta_pow_q;
  reg [GW-1:0] beta;
  wire [NVU_RS_POS_W-1:0] beta_exp = 6'd0 - solve_n;

  // alpha^beta_exp by its binary digits, each step a constant product
  always @(*) begin
    beta = 6'd1;
    for (i = 0; i < NVU_RS_POS_W; i = i + 1) begin
      if (beta_exp[i]) beta = gf_mul(beta, alpha_pow(1 << i));
    end
  end

  reg [NT*GW-1:0] term_lam_q;
  reg [NO*GW-1:0] term_om_q;
  reg [NT*GW-1:0] term_lam_start;
  reg [NO*GW-1:0] term_om_start;
  reg [NT*GW-1:0] term_lam_next;
  reg [NO*GW-1:0] term_om_next;

  always @(*) begin
    for (i = 0; i < NT; i = i + 1) begin
      term_lam_start[i*GW+:GW] = gf_mul(lambda_q[i*GW+:GW], beta_pow_q[i*GW+:GW]);
      term_lam_next[i*GW+:GW]  = gf_mul(term_lam_q[i*GW+:GW], alpha_pow(i));
    end
    for (i = 0; i < NO; i = i + 1) begin
      term_om_start[i*GW+:GW] = gf_mul(omega[i*GW+:GW], beta_pow_q[i*GW+:GW]);
      term_om_next[i*GW+:GW]  = gf_mul(term_om_q[i*GW+:GW], alpha_pow(i));
    end
  end

  // ==========================================================================
  // Control
  // ==========================================================================
  reg [NVU_RS_POS_W-1:0] pos_q;
  reg [GW-1:0] xinv_q;
  reg [DRAIN_W-1:0] drain_q;

  wire chien_step = (state_q == ST_CHIEN);
  wire chien_end = chien_step & (pos_q == {NVU_RS_POS_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q    <= ST_IDLE;
      syn_q      <= {(NP * GW) {1'b0}};
      n_q        <= {NVU_RS_POS_W{1'b0}};
      lambda_q   <= {(NL * GW) {1'b0}};
      prev_q     <= {((NL - 1) * GW) {1'b0}};
      win_q      <= {(NL * GW) {1'b0}};
      rest_q     <= {((NP - 1) * GW) {1'b0}};
      gamma_q    <= {GW{1'b0}};
      delta_q    <= {GW{1'b0}};
      len_q      <= {LEN_W{1'b0}};
      iter_q     <= {ITER_W{1'b0}};
      term_lam_q <= {(NT * GW) {1'b0}};
      term_om_q  <= {(NO * GW) {1'b0}};
      beta_pow_q <= {(NT * GW) {1'b0}};
      pos_q      <= {NVU_RS_POS_W{1'b0}};
      xinv_q     <= {GW{1'b0}};
      drain_q    <= {DRAIN_W{1'b0}};
    end else if (dem_clear) begin
      state_q <= ST_IDLE;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (solve_start) begin
            state_q    <= ST_DELTA;
            syn_q      <= solve_syn;
            n_q        <= solve_n;
            lambda_q   <= {{((NL - 1) * GW) {1'b0}}, 6'd1};
            prev_q     <= {{((NL - 2) * GW) {1'b0}}, 6'd1};
            win_q      <= {{((NL - 1) * GW) {1'b0}}, solve_syn[0+:GW]};
            rest_q     <= solve_syn[GW+:(NP-1)*GW];
            gamma_q    <= 6'd1;
            len_q      <= {LEN_W{1'b0}};
            iter_q     <= {ITER_W{1'b0}};
            beta_pow_q <= {{((NT - 2) * GW) {1'b0}}, beta, 6'd1};
          end
        end

        ST_DELTA: begin
          state_q <= ST_UPDATE;
          delta_q <= delta;

          // beta^2 in the first iteration, beta^3 and beta^4 in the second
          if (iter_q == {ITER_W{1'b0}}) begin
            beta_pow_q[2*GW+:GW] <= gf_mul(beta_pow_q[GW+:GW], beta_pow_q[GW+:GW]);
          end else if (iter_q == {{(ITER_W - 1) {1'b0}}, 1'b1}) begin
            beta_pow_q[3*GW+:GW] <= gf_mul(beta_pow_q[2*GW+:GW], beta_pow_q[GW+:GW]);
            beta_pow_q[4*GW+:GW] <= gf_mul(beta_pow_q[2*GW+:GW], beta_pow_q[2*GW+:GW]);
          end
        end

        ST_UPDATE: begin
          lambda_q <= lambda_next;
          win_q    <= {win_q[(NL-1)*GW-1:0], rest_q[0+:GW]};
          rest_q   <= {{GW{1'b0}}, rest_q[(NP-1)*GW-1:GW]};
          iter_q   <= iter_q + 1'b1;
          if (grow) begin
            prev_q  <= lambda_q[(NL-1)*GW-1:0];
            len_q   <= iter_ext + 1'b1 - len_q;
            gamma_q <= delta_q;
          end else begin
            prev_q <= prev_shift[(NL-1)*GW-1:0];
          end
          state_q <= (iter_q == NP[ITER_W-1:0] - 1'b1) ? ST_OMEGA : ST_DELTA;
        end

        ST_OMEGA: begin
          state_q    <= ST_CHIEN;
          term_lam_q <= term_lam_start;
          term_om_q  <= term_om_start;
          pos_q      <= n_q - 1'b1;
          xinv_q     <= beta_pow_q[GW+:GW];
        end

        ST_CHIEN: begin
          term_lam_q <= term_lam_next;
          term_om_q  <= term_om_next;
          pos_q      <= pos_q - 1'b1;
          xinv_q     <= gf_mul(xinv_q, 6'd2);
          if (chien_end) begin
            state_q <= ST_DRAIN;
            drain_q <= NVU_RS_CHIEN_LAT[DRAIN_W-1:0];
          end
        end

        ST_DRAIN: begin
          drain_q <= drain_q - 1'b1;
          if (drain_q == {{(DRAIN_W - 1) {1'b0}}, 1'b1}) begin
            state_q <= ST_DONE;
          end
        end

        ST_DONE: begin
          if (solve_ack) begin
            state_q <= ST_IDLE;
          end
        end

        default: begin
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

  // ==========================================================================
  // Chien and Forney pipeline
  // ==========================================================================
  // Error value e = X^-1 Omega(X^-1) / (odd part of Lambda at X^-1)
  reg [GW-1:0] lam_sum;
  reg [GW-1:0] om_sum;

  always @(*) begin
    lam_sum = {GW{1'b0}};
    om_sum  = {GW{1'b0}};
    for (i = 0; i < NT; i = i + 1) begin
      lam_sum = lam_sum ^ term_lam_q[i*GW+:GW];
    end
    for (i = 0; i < NO; i = i + 1) begin
      om_sum = om_sum ^ term_om_q[i*GW+:GW];
    end
  end

  wire [GW-1:0] lam_odd = term_lam_q[1*GW+:GW] ^ term_lam_q[3*GW+:GW];

  reg root_a_q;
  reg [GW-1:0] odd_a_q;
  reg [GW-1:0] om_a_q;
  reg [GW-1:0] xinv_a_q;
  reg [NVU_RS_POS_W-1:0] pos_a_q;
  reg root_b_q;
  reg [GW-1:0] odd_inv_b_q;
  reg [GW-1:0] num_b_q;
  reg [NVU_RS_POS_W-1:0] pos_b_q;
  reg zero_b_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      root_a_q    <= 1'b0;
      odd_a_q     <= {GW{1'b0}};
      om_a_q      <= {GW{1'b0}};
      xinv_a_q    <= {GW{1'b0}};
      pos_a_q     <= {NVU_RS_POS_W{1'b0}};
      root_b_q    <= 1'b0;
      odd_inv_b_q <= {GW{1'b0}};
      num_b_q     <= {GW{1'b0}};
      pos_b_q     <= {NVU_RS_POS_W{1'b0}};
      zero_b_q    <= 1'b0;
    end else if (dem_clear) begin
      root_a_q <= 1'b0;
      root_b_q <= 1'b0;
    end else begin
      root_a_q    <= chien_step & (lam_sum == {GW{1'b0}});
      odd_a_q     <= lam_odd;
      om_a_q      <= om_sum;
      xinv_a_q    <= xinv_q;
      pos_a_q     <= pos_q;

      root_b_q    <= root_a_q;
      odd_inv_b_q <= gf_inv(odd_a_q);
      num_b_q     <= gf_mul(om_a_q, xinv_a_q);
      pos_b_q     <= pos_a_q;
      zero_b_q    <= (odd_a_q == {GW{1'b0}});
    end
  end

  // Roots at positions beyond the shortened block count against the block
  reg [NVU_RS_NERR_W-1:0] found_q;
  reg bad_q;

  wire root_in_block = root_b_q & (pos_b_q < n_q);
  wire [GW-1:0] err_val = gf_mul(num_b_q, odd_inv_b_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found_q    <= {NVU_RS_NERR_W{1'b0}};
      bad_q      <= 1'b0;
      solve_pos  <= {(NVU_RS_T * NVU_RS_POS_W) {1'b0}};
      solve_val  <= {(NVU_RS_T * GW) {1'b0}};
      solve_fail <= 1'b0;
      solve_nerr <= {NVU_RS_NERR_W{1'b0}};
    end else if (dem_clear | (state_q == ST_OMEGA)) begin
      found_q   <= {NVU_RS_NERR_W{1'b0}};
      bad_q     <= 1'b0;
      solve_val <= {(NVU_RS_T * GW) {1'b0}};
    end else begin
      if (root_b_q) begin
        if (~root_in_block | zero_b_q | (found_q == NVU_RS_T[NVU_RS_NERR_W-1:0])) begin
          bad_q <= 1'b1;
        end else begin
          solve_pos[found_q[1:0]*NVU_RS_POS_W+:NVU_RS_POS_W] <= pos_b_q;
          solve_val[found_q[1:0]*GW+:GW] <= err_val;
          found_q <= found_q + 1'b1;
        end
      end

      // Result, the root count must match the locator degree
      if ((state_q == ST_DRAIN) && (drain_q == {{(DRAIN_W - 1) {1'b0}}, 1'b1})) begin
        solve_fail <= bad_q | (len_q > NVU_RS_T[LEN_W-1:0]) | ({1'b0, found_q} != len_q);
        solve_nerr <= (bad_q | ({1'b0, found_q} != len_q)) ? {NVU_RS_NERR_W{1'b0}} : found_q;
      end
    end
  end

  assign solve_busy = (state_q != ST_IDLE);
  assign solve_done = (state_q == ST_DONE);

endmodule
