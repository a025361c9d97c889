// ============================================================================
// nvu_acq_stat.v : noncoherent slot statistics and round results
// ============================================================================
module nvu_acq_stat (
    clk,
    rst_n,
    cfg_prf,
    cfg_code_len,
    cfg_acq_m,
    corr_i,
    corr_q,
    corr_valid,
    corr_first,
    corr_cyc,
    step_in,
    delta_in,
    res_end,
    res_dirty,
    res_peak,
    res_slot,
    res_time,
    res_sum,
    res_rescale,
    res_delta,
    res_first
);

  // Shared constants, most of them used by other units
  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_rfe_defs.vh"
  `include "nvu_acq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer LONG_CODE_LEN = NVU_ACQ_LC_LONG;

  localparam integer SUM_W = NVU_ACQ_NOISE_W;
  localparam integer RING_N = LONG_CODE_LEN;
  localparam integer G = NVU_ACQ_GROUPS;
  localparam [NVU_ACQ_SLOT_W-1:0] LC_SHORT = NVU_ACQ_LC_SHORT[NVU_ACQ_SLOT_W-1:0];
  localparam [NVU_ACQ_SLOT_W-1:0] LC_LONG = LONG_CODE_LEN[NVU_ACQ_SLOT_W-1:0];
  localparam [NVU_ACQ_DIRTY_W-1:0] DIRTY_LOAD = NVU_ACQ_DIRTY[NVU_ACQ_DIRTY_W-1:0];
  localparam signed [NVU_GAIN_DELTA_W:0] DELTA_MAX = (1 << (NVU_GAIN_DELTA_W - 1)) - 1;
  localparam signed [NVU_GAIN_DELTA_W:0] DELTA_MIN = -(1 << (NVU_GAIN_DELTA_W - 1));

  input wire clk;
  input wire rst_n;
  input wire cfg_prf;
  input wire cfg_code_len;
  input wire [NVU_M_W-1:0] cfg_acq_m;
  input wire [NVU_LANES*NVU_ACQ_SUM_W-1:0] corr_i;
  input wire [NVU_LANES*NVU_ACQ_SUM_W-1:0] corr_q;
  input wire corr_valid;
  input wire corr_first;
  input wire [NVU_CYC_W-1:0] corr_cyc;
  input wire step_in;
  input wire [NVU_GAIN_DELTA_W-1:0] delta_in;
  output reg res_end;
  output reg res_dirty;
  output reg [NVU_ACQ_STAT_W-1:0] res_peak;
  output reg [NVU_ACQ_SLOT_W-1:0] res_slot;
  output reg [NVU_TIME_W-1:0] res_time;
  output reg [SUM_W-1:0] res_sum;
  output reg res_rescale;
  output reg [NVU_GAIN_DELTA_W-1:0] res_delta;
  output reg res_first;

  wire spread_two = cfg_prf;
  wire [NVU_ACQ_SLOT_W-1:0] code_len = cfg_code_len ? LC_LONG : LC_SHORT;
  wire [NVU_ACQ_SLOT_W-1:0] slot_final = code_len - 1'b1;

  // ==========================================================================
  // Magnitudes
  // ==========================================================================
  reg [NVU_LANES*NVU_ACQ_MAG_W-1:0] mag_s1;
  reg valid_s1;
  reg first_s1;
  reg [NVU_CYC_W-1:0] cyc_s1;

  function [NVU_ACQ_MAG_W-1:0] abs_corr;
    input [NVU_ACQ_SUM_W-1:0] value;
    begin
      abs_corr = value[NVU_ACQ_SUM_W-1] ? -value : value;
    end
  endfunction

  function [NVU_ACQ_MAG_W-1:0] approx_mag;
    input [NVU_ACQ_SUM_W-1:0] value_i;
    input [NVU_ACQ_SUM_W-1:0] value_q;
    reg [NVU_ACQ_MAG_W-1:0] abs_i;
    reg [NVU_ACQ_MAG_W-1:0] abs_q;
    begin
      abs_i = abs_corr(value_i);
      abs_q = abs_corr(value_q);
      if (abs_i >= abs_q) begin
        approx_mag = abs_i + {1'b0, abs_q[NVU_ACQ_MAG_W-1:1]};
      end else begin
        approx_mag = abs_q + {1'b0, abs_i[NVU_ACQ_MAG_W-1:1]};
      end
    end
  endfunction

  integer k;

  always @(posedge clk) begin
    for (k = 0; k < NVU_LANES; k = k + 1) begin
      mag_s1[k*NVU_ACQ_MAG_W+:NVU_ACQ_MAG_W] <= approx_mag(corr_i[k*NVU_ACQ_SUM_W+:NVU_ACQ_SUM_W],
                                                           corr_q[k*NVU_ACQ_SUM_W+:NVU_ACQ_SUM_W]);
    end
    cyc_s1 <= corr_cyc;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      first_s1 <= 1'b0;
    end else begin
      valid_s1 <= corr_valid;
      first_s1 <= corr_valid && corr_first;
    end
  end

  // ==========================================================================
  // Slot values, one per group of L lanes
  // ==========================================================================
  reg [G*NVU_ACQ_VAL_W-1:0] val_s2;
  reg valid_s2;
  reg first_s2;
  reg [NVU_CYC_W-1:0] cyc_s2;
  reg [G*NVU_ACQ_PAIR_W-1:0] pair;
  reg [G*NVU_ACQ_VAL_W-1:0] val_next;

  always @(*) begin
    for (k = 0; k < G; k = k + 1) begin
      pair[k*NVU_ACQ_PAIR_W+:NVU_ACQ_PAIR_W] = {1'b0, mag_s1[(2*k)*NVU_ACQ_MAG_W+:NVU_ACQ_MAG_W]} +
                                              {1'b0, mag_s1[(2*k+1)*NVU_ACQ_MAG_W+:NVU_ACQ_MAG_W]};
    end
    for (k = 0; k < G; k = k + 1) begin
      if (spread_two) begin
        val_next[k*NVU_ACQ_VAL_W+:NVU_ACQ_VAL_W] = {1'b0, pair[k*NVU_ACQ_PAIR_W+:NVU_ACQ_PAIR_W]};
      end else if (k < G / 2) begin
        val_next[k*NVU_ACQ_VAL_W+:NVU_ACQ_VAL_W] =
            {1'b0, pair[(2*k)*NVU_ACQ_PAIR_W+:NVU_ACQ_PAIR_W]} +
            {1'b0, pair[(2*k+1)*NVU_ACQ_PAIR_W+:NVU_ACQ_PAIR_W]};
      end else begin
        val_next[k*NVU_ACQ_VAL_W+:NVU_ACQ_VAL_W] = {NVU_ACQ_VAL_W{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    val_s2 <= val_next;
    cyc_s2 <= cyc_s1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      first_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
      first_s2 <= first_s1;
    end
  end

  // ==========================================================================
  // Slot and symbol position, gain-step bookkeeping
  // ==========================================================================
  reg [NVU_ACQ_SLOT_W-1:0] slot_count;
  reg [NVU_M_W-1:0] sym_count;
  reg round_dirty;
  reg [NVU_ACQ_DIRTY_W-1:0] dirty_count;
  reg [NVU_GAIN_DELTA_W-1:0] pend_delta;

  wire [2:0] groups = spread_two ? 3'd4 : 3'd2;
  wire [NVU_ACQ_SLOT_W-1:0] base_slot = first_s2 ? {NVU_ACQ_SLOT_W{1'b0}} : slot_count;
  wire [NVU_M_W-1:0] base_sym = first_s2 ? {NVU_M_W{1'b0}} : sym_count;
  wire [NVU_M_W-1:0] sym_inc = (base_sym + 1'b1 == cfg_acq_m) ? {NVU_M_W{1'b0}} : base_sym + 1'b1;
  wire [NVU_ACQ_SLOT_W:0] slot_adv = {1'b0, base_slot} + {{(NVU_ACQ_SLOT_W - 2) {1'b0}}, groups};
  wire slot_wrap = slot_adv >= {1'b0, code_len};
  wire [NVU_ACQ_SLOT_W-1:0] slot_next = slot_wrap ? slot_adv[NVU_ACQ_SLOT_W-1:0] - code_len :
                                                   slot_adv[NVU_ACQ_SLOT_W-1:0];
  wire dirty_open = (dirty_count != 0);
  wire dirty_now = step_in || dirty_open;
  wire rescale_now = (dirty_count == 1) && !step_in;
  wire [NVU_GAIN_DELTA_W-1:0] pend_live = dirty_open ? pend_delta : {NVU_GAIN_DELTA_W{1'b0}};
  wire signed [NVU_GAIN_DELTA_W:0] delta_sum = $signed(
      {pend_live[NVU_GAIN_DELTA_W-1], pend_live}
  ) + $signed(
      {delta_in[NVU_GAIN_DELTA_W-1], delta_in}
  );

  reg [G-1:0] grp_active;
  reg [G-1:0] grp_first;
  reg [G-1:0] grp_last;
  reg [G-1:0] grp_end;
  reg [G-1:0] grp_begin;
  reg [G*NVU_ACQ_SLOT_W-1:0] grp_slot;
  reg [NVU_ACQ_SLOT_W:0] slot_sum;
  reg [NVU_M_W-1:0] grp_sym;
  reg round_end;
  reg round_end_last;

  always @(*) begin
    round_end = 1'b0;
    round_end_last = 1'b0;
    for (k = 0; k < G; k = k + 1) begin
      grp_active[k] = valid_s2 && (k < groups);
      slot_sum = {1'b0, base_slot} + k[NVU_ACQ_SLOT_W:0];
      if (slot_sum >= {1'b0, code_len}) begin
        slot_sum = slot_sum - {1'b0, code_len};
        grp_sym  = sym_inc;
      end else begin
        grp_sym = base_sym;
      end
      grp_slot[k*NVU_ACQ_SLOT_W+:NVU_ACQ_SLOT_W] = slot_sum[NVU_ACQ_SLOT_W-1:0];
      grp_first[k] = (grp_sym == 0);
      grp_last[k] = (grp_sym + 1'b1 == cfg_acq_m);
      grp_end[k] = grp_active[k] && grp_last[k] && (slot_sum[NVU_ACQ_SLOT_W-1:0] == slot_final);
      grp_begin[k] = grp_active[k] && grp_last[k] && (slot_sum == 0);
      if (grp_end[k]) begin
        round_end = 1'b1;
        round_end_last = (k[2:0] + 3'd1 == groups);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_count  <= {NVU_ACQ_SLOT_W{1'b0}};
      sym_count   <= {NVU_M_W{1'b0}};
      round_dirty <= 1'b0;
      dirty_count <= {NVU_ACQ_DIRTY_W{1'b0}};
      pend_delta  <= {NVU_GAIN_DELTA_W{1'b0}};
    end else begin
      if (valid_s2) begin
        slot_count <= slot_next;
        sym_count  <= slot_wrap ? sym_inc : base_sym;
        if (round_end) begin
          round_dirty <= dirty_now && !round_end_last;
        end else begin
          round_dirty <= (round_dirty && !first_s2) || dirty_now;
        end
      end
      if (step_in) begin
        dirty_count <= DIRTY_LOAD;
        if (delta_sum > DELTA_MAX) begin
          pend_delta <= DELTA_MAX[NVU_GAIN_DELTA_W-1:0];
        end else if (delta_sum < DELTA_MIN) begin
          pend_delta <= DELTA_MIN[NVU_GAIN_DELTA_W-1:0];
        end else begin
          pend_delta <= delta_sum[NVU_GAIN_DELTA_W-1:0];
        end
      end else if (dirty_count != 0) begin
        dirty_count <= dirty_count - 1'b1;
      end
    end
  end

  // ==========================================================================
  // Statistics ring, rotated by one group of slots per cycle
  // ==========================================================================
  // The ring also turns between runs and past the code length. Its contents are
  // never read there, because the first symbol of every run overwrites each slot.
  reg [RING_N*NVU_ACQ_STAT_W-1:0] ring;
  reg [G*NVU_ACQ_STAT_W-1:0] fresh;

  always @(*) begin
    for (k = 0; k < G; k = k + 1) begin
      fresh[k*NVU_ACQ_STAT_W+:NVU_ACQ_STAT_W] =
          (grp_first[k] ? {NVU_ACQ_STAT_W{1'b0}} : ring[k*NVU_ACQ_STAT_W+:NVU_ACQ_STAT_W]) +
          {{(NVU_ACQ_STAT_W - NVU_ACQ_VAL_W) {1'b0}}, val_s2[k*NVU_ACQ_VAL_W+:NVU_ACQ_VAL_W]};
    end
  end

  wire [NVU_ACQ_SLOT_W-1:0] ring_tail = code_len - {{(NVU_ACQ_SLOT_W - 3) {1'b0}}, groups};

  genvar j;
  generate
    for (j = 0; j < RING_N; j = j + 1) begin : g_ring
      localparam [NVU_ACQ_SLOT_W-1:0] POS = j;
      localparam integer NEAR = (j + 2) % RING_N;
      localparam integer FAR = (j + 4) % RING_N;
      wire [1:0] fresh_index = POS[1:0] - ring_tail[1:0];
      reg [NVU_ACQ_STAT_W-1:0] ring_next;

      always @(*) begin
        if (POS < ring_tail) begin
          ring_next = spread_two ? ring[FAR*NVU_ACQ_STAT_W+:NVU_ACQ_STAT_W]
                                 : ring[NEAR*NVU_ACQ_STAT_W+:NVU_ACQ_STAT_W];
        end else begin
          ring_next = fresh[fresh_index*NVU_ACQ_STAT_W+:NVU_ACQ_STAT_W];
        end
      end

      always @(posedge clk) begin
        ring[j*NVU_ACQ_STAT_W+:NVU_ACQ_STAT_W] <= ring_next;
      end
    end
  endgenerate

  // ==========================================================================
  // Last-symbol candidates
  // ==========================================================================
  reg [G*NVU_ACQ_STAT_W-1:0] cand_val_s3;
  reg [G-1:0] cand_ok_s3;
  reg [G*NVU_ACQ_SLOT_W-1:0] cand_slot_s3;
  reg [NVU_CYC_W-1:0] cyc_s3;
  reg spread_s3;
  reg begin_s3;
  reg end_s3;
  reg dirty_s3;
  reg rescale_s3;
  reg [NVU_GAIN_DELTA_W-1:0] delta_s3;
  reg first_s3;

  always @(posedge clk) begin
    cand_val_s3  <= fresh;
    cand_slot_s3 <= grp_slot;
    cyc_s3       <= cyc_s2;
    spread_s3    <= spread_two;
    delta_s3     <= pend_delta;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_ok_s3 <= {G{1'b0}};
      begin_s3   <= 1'b0;
      end_s3     <= 1'b0;
      dirty_s3   <= 1'b0;
      rescale_s3 <= 1'b0;
      first_s3   <= 1'b0;
    end else begin
      cand_ok_s3 <= grp_active & grp_last;
      begin_s3   <= |grp_begin;
      end_s3     <= round_end;
      dirty_s3   <= (round_dirty && !first_s2) || dirty_now;
      rescale_s3 <= rescale_now;
      first_s3   <= first_s2;
    end
  end

  // ==========================================================================
  // Largest candidate of the cycle, earliest slot on a tie
  // ==========================================================================
  reg [NVU_ACQ_STAT_W-1:0] best_val;
  reg [NVU_ACQ_SLOT_W-1:0] best_slot;
  reg [NVU_LANE_W-1:0] best_lane;
  reg best_ok;
  reg [SUM_W-1:0] part_sum;

  always @(*) begin
    best_ok   = 1'b0;
    best_val  = {NVU_ACQ_STAT_W{1'b0}};
    best_slot = {NVU_ACQ_SLOT_W{1'b0}};
    best_lane = {NVU_LANE_W{1'b0}};
    part_sum  = {SUM_W{1'b0}};
    for (k = 0; k < G; k = k + 1) begin
      if (cand_ok_s3[k]) begin
        part_sum = part_sum + {{(SUM_W - NVU_ACQ_STAT_W) {1'b0}},
                               cand_val_s3[k*NVU_ACQ_STAT_W+:NVU_ACQ_STAT_W]};
        if (!best_ok || (cand_val_s3[k*NVU_ACQ_STAT_W+:NVU_ACQ_STAT_W] > best_val)) begin
          best_ok   = 1'b1;
          best_val  = cand_val_s3[k*NVU_ACQ_STAT_W+:NVU_ACQ_STAT_W];
          best_slot = cand_slot_s3[k*NVU_ACQ_SLOT_W+:NVU_ACQ_SLOT_W];
          best_lane = spread_s3 ? {k[1:0], 1'b0} : {k[0], 2'b00};
        end
      end
    end
  end

  reg [NVU_ACQ_STAT_W-1:0] best_val_s4;
  reg [NVU_ACQ_SLOT_W-1:0] best_slot_s4;
  reg [NVU_TIME_W-1:0] best_time_s4;
  reg best_ok_s4;
  reg [SUM_W-1:0] part_sum_s4;
  reg begin_s4;
  reg end_s4;
  reg dirty_s4;
  reg rescale_s4;
  reg [NVU_GAIN_DELTA_W-1:0] delta_s4;
  reg first_s4;

  always @(posedge clk) begin
    best_val_s4  <= best_val;
    best_slot_s4 <= best_slot;
    best_time_s4 <= {cyc_s3, best_lane, {NVU_SUB_W{1'b0}}};
    part_sum_s4  <= part_sum;
    delta_s4     <= delta_s3;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best_ok_s4 <= 1'b0;
      begin_s4   <= 1'b0;
      end_s4     <= 1'b0;
      dirty_s4   <= 1'b0;
      rescale_s4 <= 1'b0;
      first_s4   <= 1'b0;
    end else begin
      best_ok_s4 <= best_ok;
      begin_s4   <= begin_s3;
      end_s4     <= end_s3;
      dirty_s4   <= dirty_s3;
      rescale_s4 <= rescale_s3;
      first_s4   <= first_s3;
    end
  end

  // ==========================================================================
  // Running peak and sum over the last symbol of the round
  // ==========================================================================
  reg [NVU_ACQ_STAT_W-1:0] run_peak;
  reg [NVU_ACQ_SLOT_W-1:0] run_slot;
  reg [NVU_TIME_W-1:0] run_time;
  reg [SUM_W-1:0] run_sum;
  reg [NVU_ACQ_STAT_W-1:0] peak_next;
  reg [NVU_ACQ_SLOT_W-1:0] slot_next_run;
  reg [NVU_TIME_W-1:0] time_next;
  reg [SUM_W-1:0] sum_next;

  // Full-scale correlator outputs in every slot would pass 2^24, so the sum saturates
  wire [SUM_W:0] sum_wide = {1'b0, run_sum} + {1'b0, part_sum_s4};
  wire [SUM_W-1:0] sum_sat = sum_wide[SUM_W] ? {SUM_W{1'b1}} : sum_wide[SUM_W-1:0];

  always @(*) begin
    peak_next = run_peak;
    slot_next_run = run_slot;
    time_next = run_time;
    sum_next = run_sum;
    if (begin_s4) begin
      peak_next = best_val_s4;
      slot_next_run = best_slot_s4;
      time_next = best_time_s4;
      sum_next = part_sum_s4;
    end else if (best_ok_s4) begin
      sum_next = sum_sat;
      if (best_val_s4 > run_peak) begin
        peak_next = best_val_s4;
        slot_next_run = best_slot_s4;
        time_next = best_time_s4;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_peak    <= {NVU_ACQ_STAT_W{1'b0}};
      run_slot    <= {NVU_ACQ_SLOT_W{1'b0}};
      run_time    <= {NVU_TIME_W{1'b0}};
      run_sum     <= {SUM_W{1'b0}};
      res_end     <= 1'b0;
      res_dirty   <= 1'b0;
      res_peak    <= {NVU_ACQ_STAT_W{1'b0}};
      res_slot    <= {NVU_ACQ_SLOT_W{1'b0}};
      res_time    <= {NVU_TIME_W{1'b0}};
      res_sum     <= {SUM_W{1'b0}};
      res_rescale <= 1'b0;
      res_delta   <= {NVU_GAIN_DELTA_W{1'b0}};
      res_first   <= 1'b0;
    end else begin
      run_peak    <= peak_next;
      run_slot    <= slot_next_run;
      run_time    <= time_next;
      run_sum     <= sum_next;
      res_end     <= end_s4;
      res_dirty   <= dirty_s4;
      res_rescale <= rescale_s4;
      res_delta   <= delta_s4;
      res_first   <= first_s4;
      if (end_s4) begin
        res_peak <= peak_next;
        res_slot <= slot_next_run;
        res_time <= time_next;
        res_sum  <= sum_next;
      end
    end
  end

endmodule
