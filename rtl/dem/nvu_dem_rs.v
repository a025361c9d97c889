// ============================================================================
// nvu_dem_rs.v : RS(63,55) decoder for shortened blocks
// ============================================================================
module nvu_dem_rs (
    clk,
    rst_n,
    dem_clear,
    rs_in_valid,
    rs_in_first,
    rs_in_k,
    rs_in_sym,
    rs_out_valid,
    rs_out_sym,
    rs_out_last,
    rs_out_fail,
    rs_out_nerr,
    rs_busy
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_code_defs.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "nvu_gf_func.vh"

  localparam integer GW = NVU_GF_W;
  localparam integer PW = NVU_RS_POS_W;
  localparam integer NP = NVU_RS_PAR;
  localparam integer SLW = NVU_RS_SLOT_W;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;
  input wire dem_clear;
  input wire rs_in_valid;
  input wire rs_in_first;
  input wire [PW-1:0] rs_in_k;
  input wire [GW-1:0] rs_in_sym;
  output reg rs_out_valid;
  output reg [GW-1:0] rs_out_sym;
  output reg rs_out_last;
  output reg rs_out_fail;
  output reg [NVU_RS_NERR_W-1:0] rs_out_nerr;
  output wire rs_busy;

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

  // ==========================================================================
  // Syndromes and block store
  // ==========================================================================
  // Horner steps S_i = S_i alpha^i + r, first symbol sent is the highest power
  reg [NP*GW-1:0] syn_q;
  reg [NP*GW-1:0] syn_next;
  reg [PW:0] cnt_q;
  reg [PW-1:0] len_q;
  reg [PW-1:0] k_q;
  reg open_q;
  reg [SLW-1:0] slot_w_q;
  integer i;

  always @(*) begin
    for (i = 0; i < NP; i = i + 1) begin
      syn_next[i*GW+:GW] = rs_in_first ? rs_in_sym :
          gf_mul(syn_q[i*GW+:GW], alpha_pow(i + 1)) ^ rs_in_sym;
    end
  end

  wire [PW:0] cnt_now = rs_in_first ? {(PW + 1) {1'b0}} : cnt_q;
  wire [PW-1:0] len_now = rs_in_first ? rs_in_k + NP[PW-1:0] : len_q;
  wire blk_end = rs_in_valid & (cnt_now == {1'b0, len_now - 1'b1});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      syn_q    <= {(NP * GW) {1'b0}};
      cnt_q    <= {(PW + 1) {1'b0}};
      len_q    <= {PW{1'b0}};
      k_q      <= {PW{1'b0}};
      open_q   <= 1'b0;
      slot_w_q <= {SLW{1'b0}};
    end else if (dem_clear) begin
      open_q   <= 1'b0;
      slot_w_q <= {SLW{1'b0}};
    end else if (rs_in_valid) begin
      syn_q  <= syn_next;
      cnt_q  <= cnt_now + 1'b1;
      len_q  <= len_now;
      open_q <= ~blk_end;
      if (rs_in_first) begin
        k_q <= rs_in_k;
      end
      if (blk_end) begin
        slot_w_q <= slot_w_q + 1'b1;
      end
    end
  end

  wire [GW-1:0] mem_rdata;
  wire rd_en;
  wire [NVU_RS_MEM_AW-1:0] rd_addr;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [GW-1:0] mem_port_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  nvu_ram_2p #(
      .DEPTH(NVU_RS_MEM_DEPTH),
      .WIDTH(GW),
      .AW   (NVU_RS_MEM_AW)
  ) u_blk_ram (
      .clk    (clk),
      .a_en   (rs_in_valid),
      .a_we   (1'b1),
      .a_addr ({slot_w_q, cnt_now[PW-1:0]}),
      .a_wdata(rs_in_sym),
      .a_rdata(mem_port_unused),
      .b_en   (rd_en),
      .b_we   (1'b0),
      .b_addr (rd_addr),
      .b_wdata({GW{1'b0}}),
      .b_rdata(mem_rdata)
  );

  // ==========================================================================
  // Hand-over to the solver
  // ==========================================================================
  reg hold_q;
  reg [NP*GW-1:0] hold_syn_q;
  reg [PW-1:0] hold_len_q;
  reg [PW-1:0] hold_k_q;
  reg [SLW-1:0] hold_slot_q;
  reg [PW-1:0] sol_k_q;
  reg [SLW-1:0] sol_slot_q;
  reg [PW-1:0] sol_len_q;

  wire solve_busy;
  wire solve_done;
  wire solve_fail;
  wire [NVU_RS_NERR_W-1:0] solve_nerr;
  wire [NVU_RS_T*PW-1:0] solve_pos;
  wire [NVU_RS_T*GW-1:0] solve_val;
  wire solve_ack;

  wire solve_start = hold_q & ~solve_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q      <= 1'b0;
      hold_syn_q  <= {(NP * GW) {1'b0}};
      hold_len_q  <= {PW{1'b0}};
      hold_k_q    <= {PW{1'b0}};
      hold_slot_q <= {SLW{1'b0}};
      sol_k_q     <= {PW{1'b0}};
      sol_slot_q  <= {SLW{1'b0}};
      sol_len_q   <= {PW{1'b0}};
    end else if (dem_clear) begin
      hold_q <= 1'b0;
    end else begin
      if (blk_end) begin
        hold_q      <= 1'b1;
        hold_syn_q  <= syn_next;
        hold_len_q  <= len_now;
        hold_k_q    <= rs_in_first ? rs_in_k : k_q;
        hold_slot_q <= slot_w_q;
      end else if (solve_start) begin
        hold_q <= 1'b0;
      end
      if (solve_start) begin
        sol_k_q    <= hold_k_q;
        sol_slot_q <= hold_slot_q;
        sol_len_q  <= hold_len_q;
      end
    end
  end

  nvu_dem_rs_solve u_solve (
      .clk        (clk),
      .rst_n      (rst_n),
      .dem_clear  (dem_clear),
      .solve_start(solve_start),
      .solve_syn  (hold_syn_q),
      .solve_n    (hold_len_q),
      .solve_ack  (solve_ack),
      .solve_busy (solve_busy),
      .solve_done (solve_done),
      .solve_fail (solve_fail),
      .solve_nerr (solve_nerr),
      .solve_pos  (solve_pos),
      .solve_val  (solve_val)
  );

  // ==========================================================================
  // Corrected output
  // ==========================================================================
  reg out_on_q;
  reg [PW-1:0] out_idx_q;
  reg [PW-1:0] out_k_q;
  reg [PW-1:0] out_len_q;
  reg [SLW-1:0] out_slot_q;
  reg out_fail_q;
  reg [NVU_RS_NERR_W-1:0] out_nerr_q;
  reg [NVU_RS_T*PW-1:0] out_pos_q;
  reg [NVU_RS_T*GW-1:0] out_val_q;
  reg rd_q;
  reg [PW-1:0] rd_idx_q;

  assign solve_ack = solve_done & ~out_on_q;
  assign rd_en     = out_on_q;
  assign rd_addr   = {out_slot_q, out_idx_q};

  wire out_end = out_on_q & (out_idx_q == out_k_q - 1'b1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_on_q   <= 1'b0;
      out_idx_q  <= {PW{1'b0}};
      out_k_q    <= {PW{1'b0}};
      out_len_q  <= {PW{1'b0}};
      out_slot_q <= {SLW{1'b0}};
      out_fail_q <= 1'b0;
      out_nerr_q <= {NVU_RS_NERR_W{1'b0}};
      out_pos_q  <= {(NVU_RS_T * PW) {1'b0}};
      out_val_q  <= {(NVU_RS_T * GW) {1'b0}};
      rd_q       <= 1'b0;
      rd_idx_q   <= {PW{1'b0}};
    end else if (dem_clear) begin
      out_on_q <= 1'b0;
      rd_q     <= 1'b0;
    end else begin
      if (solve_ack) begin
        out_on_q   <= 1'b1;
        out_idx_q  <= {PW{1'b0}};
        out_k_q    <= sol_k_q;
        out_len_q  <= sol_len_q;
        out_slot_q <= sol_slot_q;
        out_fail_q <= solve_fail;
        out_nerr_q <= solve_nerr;
        out_pos_q  <= solve_pos;
        out_val_q  <= solve_val;
      end else if (out_on_q) begin
        out_idx_q <= out_idx_q + 1'b1;
        out_on_q  <= ~out_end;
      end
      rd_q     <= out_on_q;
      rd_idx_q <= out_idx_q;
    end
  end

  // Symbol i of the block is the coefficient of x^(n-1-i)
  wire [PW-1:0] rd_pos = out_len_q - 1'b1 - rd_idx_q;
  reg  [GW-1:0] fix;

  always @(*) begin
    fix = {GW{1'b0}};
    for (i = 0; i < NVU_RS_T; i = i + 1) begin
      if (rd_pos == out_pos_q[i*PW+:PW]) begin
        fix = fix | out_val_q[i*GW+:GW];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_out_valid <= 1'b0;
      rs_out_sym   <= {GW{1'b0}};
      rs_out_last  <= 1'b0;
      rs_out_fail  <= 1'b0;
      rs_out_nerr  <= {NVU_RS_NERR_W{1'b0}};
    end else if (dem_clear) begin
      rs_out_valid <= 1'b0;
      rs_out_last  <= 1'b0;
    end else begin
      rs_out_valid <= rd_q;
      rs_out_sym   <= out_fail_q ? mem_rdata : mem_rdata ^ fix;
      rs_out_last  <= rd_q & (rd_idx_q == out_k_q - 1'b1);
      rs_out_fail  <= rd_q & (rd_idx_q == out_k_q - 1'b1) & out_fail_q;
      rs_out_nerr  <= (rd_q & (rd_idx_q == out_k_q - 1'b1)) ? out_nerr_q : {NVU_RS_NERR_W{1'b0}};
    end
  end

  assign rs_busy = open_q | hold_q | solve_busy | out_on_q | rd_q | rs_out_valid;

endmodule
