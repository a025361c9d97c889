// ============================================================================
// nvu_cir_bank.v : accumulation bank read-modify-write with forwarding
// ============================================================================
module nvu_cir_bank (
    clk,
    rst_n,
    op_act,
    op_word,
    op_vi,
    op_vq,
    op_rep,
    dsp_mode,
    dsp_rd,
    dsp_a_word,
    dsp_b_word,
    dsp_a_data,
    dsp_b_data,
    bank_busy,
    bank_sat
);

  parameter integer AW = 7;
  parameter integer DEPTH = 128;
  parameter integer DW = 24;
  parameter integer VW = 12;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;

  input wire op_act;
  input wire [AW-1:0] op_word;
  input wire [VW-1:0] op_vi;
  input wire [VW-1:0] op_vq;
  input wire op_rep;

  input wire dsp_mode;
  input wire dsp_rd;
  input wire [AW-1:0] dsp_a_word;
  input wire [AW-1:0] dsp_b_word;
  output wire [2*DW-1:0] dsp_a_data;
  output wire [2*DW-1:0] dsp_b_data;

  output wire bank_busy;
  output reg bank_sat;

  // ==========================================================================
  // Read stage
  // ==========================================================================
  wire a_en = op_act | (dsp_mode & dsp_rd);
  wire [AW-1:0] a_addr = dsp_mode ? dsp_a_word : op_word;
  wire [2*DW-1:0] a_rdata;

  reg r_act;
  reg [AW-1:0] r_word;
  reg [VW-1:0] r_vi;
  reg [VW-1:0] r_vq;
  reg r_rep;

  // ==========================================================================
  // Add stage
  // ==========================================================================
  reg w_act;
  reg [AW-1:0] w_word;
  reg [2*DW-1:0] w_sum;
  reg x_act;
  reg [AW-1:0] x_word;
  reg [2*DW-1:0] x_sum;

  // The RAM gives stale data for a word written in the previous two cycles,
  // and undefined data when the write and the read meet in one cycle, so the
  // two newest sums of this bank are forwarded.
  wire fwd_w = w_act & (w_word == r_word);
  wire fwd_x = x_act & (x_word == r_word);
  wire [2*DW-1:0] old = fwd_w ? w_sum : (fwd_x ? x_sum : a_rdata);
  wire [2*DW-1:0] base = r_rep ? {2 * DW{1'b0}} : old;

  wire signed [DW:0] sum_i = $signed(
      {base[DW-1], base[DW-1:0]}
  ) + $signed(
      {{(DW + 1 - VW) {r_vi[VW-1]}}, r_vi}
  );
  wire signed [DW:0] sum_q = $signed(
      {base[2*DW-1], base[2*DW-1:DW]}
  ) + $signed(
      {{(DW + 1 - VW) {r_vq[VW-1]}}, r_vq}
  );

  wire ovf_i = sum_i[DW] ^ sum_i[DW-1];
  wire ovf_q = sum_q[DW] ^ sum_q[DW-1];
  wire [DW-1:0] lim_i = sum_i[DW] ? {1'b1, {(DW - 1) {1'b0}}} : {1'b0, {(DW - 1) {1'b1}}};
  wire [DW-1:0] lim_q = sum_q[DW] ? {1'b1, {(DW - 1) {1'b0}}} : {1'b0, {(DW - 1) {1'b1}}};
  wire [DW-1:0] new_i = ovf_i ? lim_i : sum_i[DW-1:0];
  wire [DW-1:0] new_q = ovf_q ? lim_q : sum_q[DW-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_act    <= 1'b0;
      w_act    <= 1'b0;
      x_act    <= 1'b0;
      bank_sat <= 1'b0;
    end else begin
      r_act    <= op_act & ~dsp_mode;
      w_act    <= r_act;
      x_act    <= w_act;
      bank_sat <= r_act & (ovf_i | ovf_q);
    end
  end

  always @(posedge clk) begin
    r_word <= op_word;
    r_vi   <= op_vi;
    r_vq   <= op_vq;
    r_rep  <= op_rep;
    w_word <= r_word;
    w_sum  <= {new_q, new_i};
    x_word <= w_word;
    x_sum  <= w_sum;
  end

  // ==========================================================================
  // Write stage and RAM
  // ==========================================================================
  wire b_en = w_act | (dsp_mode & dsp_rd);
  wire [AW-1:0] b_addr = w_act ? w_word : dsp_b_word;

  nvu_ram_2p #(
      .DEPTH(DEPTH),
      .WIDTH(2 * DW),
      .AW   (AW)
  ) u_ram (
      .clk    (clk),
      .a_en   (a_en),
      .a_we   (1'b0),
      .a_addr (a_addr),
      .a_wdata({2 * DW{1'b0}}),
      .a_rdata(a_rdata),
      .b_en   (b_en),
      .b_we   (w_act),
      .b_addr (b_addr),
      .b_wdata(w_sum),
      .b_rdata(dsp_b_data)
  );

  assign dsp_a_data = a_rdata;
  assign bank_busy  = r_act | w_act;

endmodule
