// ============================================================================
// nvu_cir_chk.sv : CIR accumulation and bank assertions
// ============================================================================

// ----------------------------------------------------------------------------
// Unit level: sample conservation, pending register, idle bounds
// ----------------------------------------------------------------------------
module nvu_cir_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        seq_abort,
    input wire        cir_idle,
    input wire        s0_start,
    input wire        kill,
    input wire        st_dsp,
    input wire [ 7:0] bank_busy,
    input wire [ 7:0] op_act,
    input wire [95:0] op_vi,
    input wire [95:0] op_vq,
    input wire        park_v,
    input wire [11:0] park_vi,
    input wire [11:0] park_vq,
    input wire        pend_v,
    input wire [11:0] pend_vi,
    input wire [11:0] pend_vq,
    input wire [ 7:0] bk_act,
    input wire [95:0] bk_vi,
    input wire [95:0] bk_vq,
    input wire        map_proc,
    input wire [ 2:0] map_min_lane,
    input wire [ 7:0] map_lacc,
    input wire [79:0] map_s0_i,
    input wire [79:0] map_s0_q
);

  // Accepted samples entering the map stage
  logic signed [39:0] acc_in_i;
  logic signed [39:0] acc_in_q;
  always_comb begin
    acc_in_i = '0;
    acc_in_q = '0;
    for (int k = 0; k < 8; k++) begin
      if (map_proc && (k >= map_min_lane) && map_lacc[k]) begin
        acc_in_i += 40'($signed(map_s0_i[k*10+:10]));
        acc_in_q += 40'($signed(map_s0_q[k*10+:10]));
      end
    end
  end

  // Values held between the map stage and the bank read stage
  logic signed [39:0] held_i;
  logic signed [39:0] held_q;
  logic signed [39:0] bank_i;
  logic signed [39:0] bank_q;
  always_comb begin
    held_i = '0;
    held_q = '0;
    bank_i = '0;
    bank_q = '0;
    for (int k = 0; k < 8; k++) begin
      if (op_act[k]) begin
        held_i += 40'($signed(op_vi[k*12+:12]));
        held_q += 40'($signed(op_vq[k*12+:12]));
      end
      if (bk_act[k]) begin
        bank_i += 40'($signed(bk_vi[k*12+:12]));
        bank_q += 40'($signed(bk_vq[k*12+:12]));
      end
    end
    if (park_v) begin
      held_i += 40'($signed(park_vi));
      held_q += 40'($signed(park_vq));
    end
    if (pend_v) begin
      held_i += 40'($signed(pend_vi));
      held_q += 40'($signed(pend_vq));
    end
  end

  // Running totals since the accumulation started: what went in at the map
  // stage and what has already left towards the banks
  logic signed [39:0] sum_in_i;
  logic signed [39:0] sum_in_q;
  logic signed [39:0] sum_out_i;
  logic signed [39:0] sum_out_q;
  logic               live;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_in_i  <= '0;
      sum_in_q  <= '0;
      sum_out_i <= '0;
      sum_out_q <= '0;
      live      <= 1'b0;
    end else if (kill) begin
      live <= 1'b0;
    end else begin
      if (s0_start) begin
        sum_in_i  <= acc_in_i;
        sum_in_q  <= acc_in_q;
        sum_out_i <= '0;
        sum_out_q <= '0;
        live      <= 1'b1;
      end else begin
        sum_in_i  <= sum_in_i + acc_in_i;
        sum_in_q  <= sum_in_q + acc_in_q;
        sum_out_i <= sum_out_i + bank_i;
        sum_out_q <= sum_out_q + bank_q;
      end
    end
  end

  // Every accepted sample is in flight or has reached a bank operation
  property p_conserve;
    @(posedge clk) disable iff (!rst_n || !live) (sum_in_i == sum_out_i + bank_i + held_i) &&
        (sum_in_q == sum_out_q + bank_q + held_q);
  endproperty
  a_conserve :
  assert property (p_conserve)
  else $error("cir: accepted sample lost or duplicated before the banks");

  // A skip never finds the pending register occupied
  property p_pend_free;
    @(posedge clk) disable iff (!rst_n) park_v |-> !pend_v;
  endproperty
  a_pend_free :
  assert property (p_pend_free)
  else $error("cir: pending register overflow");

  // The despreader reads only drained banks
  property p_dsp_drained;
    @(posedge clk) disable iff (!rst_n) st_dsp |-> (bank_busy == 8'd0) && !pend_v && (bk_act == 8'd0);
  endproperty
  a_dsp_drained :
  assert property (p_dsp_drained)
  else $error("cir: despreading with accesses in flight");

  // Abort reaches idle in the next cycle, well inside the 8-cycle bound
  property p_abort_idle;
    @(posedge clk) disable iff (!rst_n) seq_abort |=> cir_idle;
  endproperty
  a_abort_idle :
  assert property (p_abort_idle)
  else $error("cir: not idle after abort");

endmodule

bind nvu_cir nvu_cir_chk u_cir_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .seq_abort   (seq_abort),
    .cir_idle    (cir_idle),
    .s0_start    (s0_start),
    .kill        (kill),
    .st_dsp      (st_dsp),
    .bank_busy   (bank_busy),
    .op_act      (op_act),
    .op_vi       (op_vi),
    .op_vq       (op_vq),
    .park_v      (park_v),
    .park_vi     (park_vi),
    .park_vq     (park_vq),
    .pend_v      (pend_v),
    .pend_vi     (u_route.pend_vi),
    .pend_vq     (u_route.pend_vq),
    .bk_act      (bk_act),
    .bk_vi       (bk_vi),
    .bk_vq       (bk_vq),
    .map_proc    (u_map.proc),
    .map_min_lane(u_map.min_lane),
    .map_lacc    (u_map.lane_acc),
    .map_s0_i    (u_map.s0_i),
    .map_s0_q    (u_map.s0_q)
);

// ----------------------------------------------------------------------------
// Bank level: every read-modify-write adds exactly once
// ----------------------------------------------------------------------------
module nvu_cir_bank_chk #(
    parameter integer AW    = 7,
    parameter integer DEPTH = 128,
    parameter integer DW    = 24,
    parameter integer VW    = 12
) (
    input wire            clk,
    input wire            rst_n,
    input wire            op_act,
    input wire [  AW-1:0] op_word,
    input wire [  VW-1:0] op_vi,
    input wire [  VW-1:0] op_vq,
    input wire            op_rep,
    input wire            dsp_mode,
    input wire            w_act,
    input wire [2*DW-1:0] w_sum,
    input wire [  AW-1:0] w_word,
    input wire            r_act,
    input wire [  AW-1:0] r_word,
    input wire            x_act,
    input wire [  AW-1:0] x_word
);

  // Zero-latency reference of the bank contents
  logic [2*DW-1:0] ref_mem [DEPTH];
  logic [2*DW-1:0] ref_new;
  logic [2*DW-1:0] exp_r;
  logic [2*DW-1:0] exp_w;

  function automatic logic [DW-1:0] sat_add(input logic [DW-1:0] prior,
                                            input logic [VW-1:0] addend);
    logic signed [DW:0] sum;
    sum = $signed({prior[DW-1], prior}) + $signed({{(DW + 1 - VW) {addend[VW-1]}}, addend});
    if (sum > $signed({2'b00, {(DW - 1) {1'b1}}})) return {1'b0, {(DW - 1) {1'b1}}};
    if (sum < $signed({2'b11, {(DW - 1) {1'b0}}})) return {1'b1, {(DW - 1) {1'b0}}};
    return sum[DW-1:0];
  endfunction

  always_comb begin
    ref_new = '0;
    if (op_act && !dsp_mode) begin
      ref_new[DW-1:0]    = sat_add(op_rep ? '0 : ref_mem[op_word][DW-1:0], op_vi);
      ref_new[2*DW-1:DW] = sat_add(op_rep ? '0 : ref_mem[op_word][2*DW-1:DW], op_vq);
    end
  end

  always_ff @(posedge clk) begin
    if (op_act && !dsp_mode) begin
      ref_mem[op_word] <= ref_new;
    end
    exp_r <= ref_new;
    exp_w <= exp_r;
  end

  // The written sum equals the reference, also for back-to-back accesses
  property p_rmw_exact;
    @(posedge clk) disable iff (!rst_n) w_act |-> (w_sum == exp_w);
  endproperty
  a_rmw_exact :
  assert property (p_rmw_exact)
  else $error("cir bank: read-modify-write result differs from the reference");

  // Back-to-back accesses to one word occur and are forwarded
  c_fwd_write :
  cover property (@(posedge clk) disable iff (!rst_n) r_act && w_act && (w_word == r_word));
  c_fwd_done :
  cover property (@(posedge clk) disable iff (!rst_n) r_act && x_act && (x_word == r_word));

endmodule

bind nvu_cir_bank nvu_cir_bank_chk #(
    .AW   (AW),
    .DEPTH(DEPTH),
    .DW   (DW),
    .VW   (VW)
) u_bank_chk (.*);
