// ============================================================================
// nvu_dem_vit.v : soft-decision Viterbi decoder, K = 7, rate 1/2
// ============================================================================
module nvu_dem_vit (
    clk,
    rst_n,
    dem_clear,
    vit_in_valid,
    vit_in_first,
    vit_in_last,
    vit_in_pos,
    vit_in_pol,
    vit_out_valid,
    vit_out_bit,
    vit_out_last,
    vit_busy
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_code_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;
  input wire dem_clear;
  input wire vit_in_valid;
  input wire vit_in_first;
  input wire vit_in_last;
  input wire [NVU_VIT_SOFT_W-1:0] vit_in_pos;
  input wire [NVU_VIT_SOFT_W-1:0] vit_in_pol;
  output wire vit_out_valid;
  output wire vit_out_bit;
  output wire vit_out_last;
  output wire vit_busy;

  localparam integer STATES = NVU_CONV_STATES;
  localparam integer SW = NVU_CONV_MEM;
  localparam integer PW = NVU_VIT_PM_W;
  localparam integer IW = NVU_VIT_IDX_W;
  localparam integer TW = NVU_VIT_STEP_W;
  localparam integer GROUPS_A = STATES / 4;
  localparam integer GROUPS_B = GROUPS_A / 4;
  localparam [PW-1:0] PM_INIT = NVU_VIT_PM_INIT[PW-1:0];
  localparam [TW-1:0] SPAN = NVU_VIT_SPAN[TW-1:0];
  localparam [TW-1:0] DEPTH = NVU_VIT_DEPTH[TW-1:0];
  localparam [IW-1:0] BLK = NVU_VIT_BLK[IW-1:0];

  // Request fields, {final, steps, skip, start}
  localparam integer REQ_W = 1 + 2 * TW + IW;

  // ==========================================================================
  // Branch metrics, stage 1
  // ==========================================================================
  // Cost of a coded bit b against soft value m is -m for b = 1 and m for b = 0
  wire [NVU_VIT_BM_W-1:0] pos_ext = {
    {(NVU_VIT_BM_W - NVU_VIT_SOFT_W) {vit_in_pos[NVU_VIT_SOFT_W-1]}}, vit_in_pos
  };
  wire [NVU_VIT_BM_W-1:0] pol_ext = {
    {(NVU_VIT_BM_W - NVU_VIT_SOFT_W) {vit_in_pol[NVU_VIT_SOFT_W-1]}}, vit_in_pol
  };

  reg [4*NVU_VIT_BM_W-1:0] bm_q;
  reg in_valid_q;
  reg in_first_q;
  reg in_last_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bm_q       <= {(4 * NVU_VIT_BM_W) {1'b0}};
      in_valid_q <= 1'b0;
      in_first_q <= 1'b0;
      in_last_q  <= 1'b0;
    end else if (dem_clear) begin
      in_valid_q <= 1'b0;
      in_first_q <= 1'b0;
      in_last_q  <= 1'b0;
    end else begin
      in_valid_q <= vit_in_valid;
      in_first_q <= vit_in_valid & vit_in_first;
      in_last_q  <= vit_in_valid & vit_in_last;
      if (vit_in_valid) begin
        // Index {b_pos, b_pol}
        bm_q[0*NVU_VIT_BM_W+:NVU_VIT_BM_W] <= pos_ext + pol_ext;
        bm_q[1*NVU_VIT_BM_W+:NVU_VIT_BM_W] <= pos_ext - pol_ext;
        bm_q[2*NVU_VIT_BM_W+:NVU_VIT_BM_W] <= pol_ext - pos_ext;
        bm_q[3*NVU_VIT_BM_W+:NVU_VIT_BM_W] <= -pos_ext - pol_ext;
      end
    end
  end

  // ==========================================================================
  // Add, compare, select, stage 2
  // ==========================================================================
  // State s holds u_k in bit 5 down to u_(k-5) in bit 0. Its predecessors are
  // {s[4:0], x}, and the decision x is the bit u_(k-6) that leaves the register.
  // Path metrics wrap and are compared by the sign of their difference.
  reg [STATES*PW-1:0] pm_q;
  wire [STATES*PW-1:0] pm_next;
  wire [STATES-1:0] decision;

  genvar state;
  generate
    for (state = 0; state < STATES; state = state + 1) begin : g_acs
      localparam [SW-1:0] S = state;
      localparam [SW-1:0] PRED0 = {S[SW-2:0], 1'b0};
      localparam [SW-1:0] PRED1 = {S[SW-2:0], 1'b1};
      localparam [0:0] B_POS0 = S[5] ^ S[3] ^ S[2] ^ S[0];
      localparam [0:0] B_POL0 = S[5] ^ S[4] ^ S[3] ^ S[2];
      localparam integer BM0 = 2 * B_POS0 + B_POL0;
      localparam integer BM1 = 3 - BM0;

      localparam [PW-1:0] START0 = (PRED0 == {SW{1'b0}}) ? {PW{1'b0}} : PM_INIT;

      wire [PW-1:0] old0 = in_first_q ? START0 : pm_q[PRED0*PW+:PW];
      wire [PW-1:0] old1 = in_first_q ? PM_INIT : pm_q[PRED1*PW+:PW];
      wire [NVU_VIT_BM_W-1:0] bm0 = bm_q[BM0*NVU_VIT_BM_W+:NVU_VIT_BM_W];
      wire [NVU_VIT_BM_W-1:0] bm1 = bm_q[BM1*NVU_VIT_BM_W+:NVU_VIT_BM_W];
      wire [PW-1:0] cand0 = old0 + {{(PW - NVU_VIT_BM_W) {bm0[NVU_VIT_BM_W-1]}}, bm0};
      wire [PW-1:0] cand1 = old1 + {{(PW - NVU_VIT_BM_W) {bm1[NVU_VIT_BM_W-1]}}, bm1};
      wire [PW-1:0] diff = cand1 - cand0;

      assign decision[state] = diff[PW-1];
      assign pm_next[state*PW+:PW] = diff[PW-1] ? cand1 : cand0;
    end
  endgenerate

  reg [IW-1:0] wr_idx_q;
  reg [STATES-1:0] dec_q;
  reg dec_valid_q;
  reg [IW-1:0] dec_idx_q;
  reg [IW-1:0] base_q;
  reg block_open_q;

  // Trace-back requests, raised with the symbol and queued with its best state
  wire [IW-1:0] span = in_first_q ? {{(IW - 1) {1'b0}}, 1'b1} : wr_idx_q - base_q + 1'b1;
  wire req_final = in_valid_q & in_last_q;
  wire req_block = in_valid_q & ~in_last_q & (span == {1'b0, SPAN});
  wire [IW-1:0] base_now = in_first_q ? wr_idx_q : base_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pm_q         <= {(STATES * PW) {1'b0}};
      wr_idx_q     <= {IW{1'b0}};
      dec_q        <= {STATES{1'b0}};
      dec_valid_q  <= 1'b0;
      dec_idx_q    <= {IW{1'b0}};
      base_q       <= {IW{1'b0}};
      block_open_q <= 1'b0;
    end else if (dem_clear) begin
      wr_idx_q     <= {IW{1'b0}};
      dec_valid_q  <= 1'b0;
      block_open_q <= 1'b0;
    end else begin
      dec_valid_q <= in_valid_q;
      if (in_valid_q) begin
        pm_q         <= pm_next;
        dec_q        <= decision;
        dec_idx_q    <= wr_idx_q;
        wr_idx_q     <= wr_idx_q + 1'b1;
        base_q       <= req_block ? base_now + BLK : base_now;
        block_open_q <= ~in_last_q;
      end
    end
  end

  // ==========================================================================
  // Decision memory
  // ==========================================================================
  wire tb_rd;
  wire [IW-1:0] tb_rd_addr;
  wire [STATES-1:0] tb_word;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [STATES-1:0] dec_port_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  nvu_ram_2p #(
      .DEPTH(NVU_VIT_MEM_DEPTH),
      .WIDTH(STATES),
      .AW   (IW)
  ) u_dec_ram (
      .clk    (clk),
      .a_en   (dec_valid_q),
      .a_we   (1'b1),
      .a_addr (dec_idx_q),
      .a_wdata(dec_q),
      .a_rdata(dec_port_unused),
      .b_en   (tb_rd),
      .b_we   (1'b0),
      .b_addr (tb_rd_addr),
      .b_wdata({STATES{1'b0}}),
      .b_rdata(tb_word)
  );

  // ==========================================================================
  // Best state, three compare stages
  // ==========================================================================
  reg [GROUPS_A*PW-1:0] best_a_pm_q;
  reg [GROUPS_A*SW-1:0] best_a_idx_q;
  reg [GROUPS_B*PW-1:0] best_b_pm_q;
  reg [GROUPS_B*SW-1:0] best_b_idx_q;
  reg [SW-1:0] best_q;

  // Wrapped metric a below b
  function automatic below;
    input [PW-1:0] a;
    input [PW-1:0] b;
    reg [PW-1:0] diff;
    begin
      diff  = a - b;
      below = diff[PW-1];
    end
  endfunction

  // Smallest of four with its state, the first one on a tie. The six compares run in
  // parallel to keep one subtractor in the path.
  function automatic [PW+SW-1:0] pick_min4;
    input [4*PW-1:0] metrics;
    input [4*SW-1:0] states;
    reg lt10;
    reg lt20;
    reg lt30;
    reg lt21;
    reg lt31;
    reg lt32;
    reg [3:0] win;
    integer i;
    begin
      lt10 = below(metrics[PW+:PW], metrics[0+:PW]);
      lt20 = below(metrics[2*PW+:PW], metrics[0+:PW]);
      lt30 = below(metrics[3*PW+:PW], metrics[0+:PW]);
      lt21 = below(metrics[2*PW+:PW], metrics[PW+:PW]);
      lt31 = below(metrics[3*PW+:PW], metrics[PW+:PW]);
      lt32 = below(metrics[3*PW+:PW], metrics[2*PW+:PW]);
      win[0] = ~lt10 & ~lt20 & ~lt30;
      win[1] = lt10 & ~lt21 & ~lt31;
      win[2] = lt20 & lt21 & ~lt32;
      win[3] = lt30 & lt31 & lt32;
      pick_min4 = {(PW + SW) {1'b0}};
      for (i = 0; i < 4; i = i + 1) begin
        pick_min4 = pick_min4 | ({(PW + SW) {win[i]}} & {states[i*SW+:SW], metrics[i*PW+:PW]});
      end
    end
  endfunction

  wire [GROUPS_A*PW-1:0] best_a_pm;
  wire [GROUPS_A*SW-1:0] best_a_idx;
  wire [GROUPS_B*PW-1:0] best_b_pm;
  wire [GROUPS_B*SW-1:0] best_b_idx;
  wire [SW-1:0] best;
  wire [PW-1:0] best_pm_unused;

  genvar group;
  generate
    for (group = 0; group < GROUPS_A; group = group + 1) begin : g_best_a
      localparam [SW-1:0] FIRST = 4 * group;
      assign {best_a_idx[group*SW+:SW], best_a_pm[group*PW+:PW]} = pick_min4(
          pm_q[4*group*PW+:4*PW], {FIRST + 6'd3, FIRST + 6'd2, FIRST + 6'd1, FIRST}
      );
    end

    for (group = 0; group < GROUPS_B; group = group + 1) begin : g_best_b
      assign {best_b_idx[group*SW+:SW], best_b_pm[group*PW+:PW]} = pick_min4(
          best_a_pm_q[4*group*PW+:4*PW], best_a_idx_q[4*group*SW+:4*SW]
      );
    end
  endgenerate

  assign {best, best_pm_unused} = pick_min4(best_b_pm_q, best_b_idx_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best_a_pm_q  <= {(GROUPS_A * PW) {1'b0}};
      best_a_idx_q <= {(GROUPS_A * SW) {1'b0}};
      best_b_pm_q  <= {(GROUPS_B * PW) {1'b0}};
      best_b_idx_q <= {(GROUPS_B * SW) {1'b0}};
      best_q       <= {SW{1'b0}};
    end else begin
      best_a_pm_q  <= best_a_pm;
      best_a_idx_q <= best_a_idx;
      best_b_pm_q  <= best_b_pm;
      best_b_idx_q <= best_b_idx;
      best_q       <= best;
    end
  end

  // ==========================================================================
  // Request delay and queue
  // ==========================================================================
  // A request waits NVU_VIT_BEST_LAT cycles for the best state of its symbol. The
  // queue holds two, which covers a block's final trace-back meeting the next
  // block's first one.
  reg [NVU_VIT_BEST_LAT-1:0] req_v_q;
  reg [NVU_VIT_BEST_LAT*REQ_W-1:0] req_q;

  wire [REQ_W-1:0] req_new = {
    req_final, req_final ? span[TW-1:0] : SPAN, req_final ? {TW{1'b0}} : DEPTH, wr_idx_q
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_v_q <= {NVU_VIT_BEST_LAT{1'b0}};
      req_q   <= {(NVU_VIT_BEST_LAT * REQ_W) {1'b0}};
    end else if (dem_clear) begin
      req_v_q <= {NVU_VIT_BEST_LAT{1'b0}};
    end else begin
      req_v_q <= {req_v_q[NVU_VIT_BEST_LAT-2:0], req_final | req_block};
      req_q   <= {req_q[(NVU_VIT_BEST_LAT-1)*REQ_W-1:0], req_new};
    end
  end

  wire req_arrive = req_v_q[NVU_VIT_BEST_LAT-1];
  wire [REQ_W-1:0] req_top = req_q[(NVU_VIT_BEST_LAT-1)*REQ_W+:REQ_W];
  wire [SW-1:0] req_state = req_top[REQ_W-1] ? {SW{1'b0}} : best_q;

  reg [1:0] fifo_n_q;
  reg [2*(REQ_W+SW)-1:0] fifo_q;
  wire tb_take;

  wire [REQ_W+SW-1:0] fifo_head = fifo_q[0+:REQ_W+SW];
  wire [1:0] fifo_kept = fifo_n_q - {1'b0, tb_take};
  wire [2*(REQ_W+SW)-1:0] fifo_shift = tb_take ? {{(REQ_W + SW) {1'b0}}, fifo_q[REQ_W+SW+:REQ_W+SW]} : fifo_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_n_q <= 2'd0;
      fifo_q   <= {(2 * (REQ_W + SW)) {1'b0}};
    end else if (dem_clear) begin
      fifo_n_q <= 2'd0;
    end else begin
      fifo_q <= fifo_shift;
      if (req_arrive) begin
        fifo_q[fifo_kept[0]*(REQ_W+SW)+:REQ_W+SW] <= {req_state, req_top};
      end
      fifo_n_q <= fifo_kept + {1'b0, req_arrive};
    end
  end

  // ==========================================================================
  // Trace-back engine
  // ==========================================================================
  // Reads are issued one per cycle, newest symbol first, and each step uses the
  // word read in the cycle before. Bits from step skip on are written out.
  reg tb_busy_q;
  reg [IW-1:0] tb_addr_q;
  reg [TW-1:0] tb_issue_q;
  reg [TW-1:0] tb_step_q;
  reg [TW-1:0] tb_steps_q;
  reg [TW-1:0] tb_skip_q;
  reg tb_final_q;
  reg [IW-1:0] tb_start_q;
  reg [SW-1:0] tb_state_q;
  reg proc_q;
  reg [IW-1:0] proc_addr_q;

  assign tb_take    = ~tb_busy_q & (fifo_n_q != 2'd0);
  assign tb_rd      = tb_busy_q & (tb_issue_q != {TW{1'b0}});
  assign tb_rd_addr = tb_addr_q;

  wire tb_bit = tb_word[tb_state_q];
  wire proc_last = proc_q & (tb_step_q == tb_steps_q - 1'b1);
  wire out_wr = proc_q & (tb_step_q >= tb_skip_q);
  wire out_wr_last = tb_final_q & (tb_step_q == {TW{1'b0}});
  reg [IW-1:0] commit_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_busy_q   <= 1'b0;
      tb_addr_q   <= {IW{1'b0}};
      tb_issue_q  <= {TW{1'b0}};
      tb_step_q   <= {TW{1'b0}};
      tb_steps_q  <= {TW{1'b0}};
      tb_skip_q   <= {TW{1'b0}};
      tb_final_q  <= 1'b0;
      tb_start_q  <= {IW{1'b0}};
      tb_state_q  <= {SW{1'b0}};
      proc_q      <= 1'b0;
      proc_addr_q <= {IW{1'b0}};
      commit_q    <= {IW{1'b0}};
    end else if (dem_clear) begin
      tb_busy_q <= 1'b0;
      proc_q    <= 1'b0;
      commit_q  <= {IW{1'b0}};
    end else begin
      // Load a request
      if (tb_take) begin
        tb_busy_q  <= 1'b1;
        tb_start_q <= fifo_head[0+:IW];
        tb_addr_q  <= fifo_head[0+:IW];
        tb_skip_q  <= fifo_head[IW+:TW];
        tb_steps_q <= fifo_head[IW+TW+:TW];
        tb_issue_q <= fifo_head[IW+TW+:TW];
        tb_final_q <= fifo_head[IW+2*TW];
        tb_state_q <= fifo_head[REQ_W+:SW];
        tb_step_q  <= {TW{1'b0}};
      end

      // Issue reads
      proc_q      <= tb_rd;
      proc_addr_q <= tb_addr_q;
      if (tb_rd) begin
        tb_addr_q  <= tb_addr_q - 1'b1;
        tb_issue_q <= tb_issue_q - 1'b1;
      end

      // Step back one symbol
      if (proc_q) begin
        tb_state_q <= {tb_state_q[SW-2:0], tb_bit};
        tb_step_q  <= tb_step_q + 1'b1;
      end

      // Commit the decoded span
      if (proc_last) begin
        tb_busy_q <= 1'b0;
        commit_q  <= tb_start_q - {1'b0, tb_skip_q} + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Output memory and in-order readout
  // ==========================================================================
  // Commits arrive in symbol order, so every bit below commit_q is final
  reg [IW-1:0] out_idx_q;
  reg out_rd_q;
  wire out_rd = (out_idx_q != commit_q);
  wire [1:0] out_word;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] out_port_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  nvu_ram_2p #(
      .DEPTH(NVU_VIT_MEM_DEPTH),
      .WIDTH(2),
      .AW   (IW)
  ) u_out_ram (
      .clk    (clk),
      .a_en   (out_wr),
      .a_we   (1'b1),
      .a_addr (proc_addr_q),
      .a_wdata({out_wr_last, tb_state_q[SW-1]}),
      .a_rdata(out_port_unused),
      .b_en   (out_rd),
      .b_we   (1'b0),
      .b_addr (out_idx_q),
      .b_wdata(2'b00),
      .b_rdata(out_word)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_idx_q <= {IW{1'b0}};
      out_rd_q  <= 1'b0;
    end else if (dem_clear) begin
      out_idx_q <= {IW{1'b0}};
      out_rd_q  <= 1'b0;
    end else begin
      out_rd_q <= out_rd;
      if (out_rd) begin
        out_idx_q <= out_idx_q + 1'b1;
      end
    end
  end

  assign vit_out_valid = out_rd_q;
  assign vit_out_bit = out_word[0];
  assign vit_out_last = out_rd_q & out_word[1];
  assign vit_busy = block_open_q | in_valid_q | dec_valid_q | (req_v_q != {NVU_VIT_BEST_LAT{1'b0}}) |
      (fifo_n_q != 2'd0) | tb_busy_q | out_rd | out_rd_q;

endmodule
