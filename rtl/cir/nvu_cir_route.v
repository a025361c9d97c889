// ============================================================================
// nvu_cir_route.v : lane to bank routing and pending register
// ============================================================================
module nvu_cir_route #(
    parameter integer LANES  = 8,
    parameter integer BANK_W = 3,
    parameter integer ENT_W  = 10,
    parameter integer VAL_W  = 12
) (
    clk,
    rst_n,
    kill,
    op_act,
    op_ent,
    op_vi,
    op_vq,
    op_rep,
    clr_v,
    clr_ent,
    park_v,
    park_ent,
    park_vi,
    park_vq,
    park_rep,
    bk_act,
    bk_word,
    bk_vi,
    bk_vq,
    bk_rep,
    pend_v,
    route_busy
);

  localparam integer LN = LANES;
  localparam integer BW = BANK_W;
  localparam integer BK = 1 << BANK_W;
  localparam integer EW = ENT_W;
  localparam integer AW = ENT_W - BANK_W;
  localparam integer VW = VAL_W;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;
  input wire kill;

  input wire [LN-1:0] op_act;
  input wire [LN*EW-1:0] op_ent;
  input wire [LN*VW-1:0] op_vi;
  input wire [LN*VW-1:0] op_vq;
  input wire [LN-1:0] op_rep;
  input wire clr_v;
  input wire [EW-1:0] clr_ent;
  input wire park_v;
  input wire [EW-1:0] park_ent;
  input wire [VW-1:0] park_vi;
  input wire [VW-1:0] park_vq;
  input wire park_rep;

  output reg [BK-1:0] bk_act;
  output reg [BK*AW-1:0] bk_word;
  output reg [BK*VW-1:0] bk_vi;
  output reg [BK*VW-1:0] bk_vq;
  output reg [BK-1:0] bk_rep;
  output reg pend_v;
  output wire route_busy;

  // ==========================================================================
  // Pending register
  // ==========================================================================
  reg [EW-1:0] pend_ent;
  reg [VW-1:0] pend_vi;
  reg [VW-1:0] pend_vq;
  reg pend_rep;

  wire [BW-1:0] pend_bank = pend_ent[BW-1:0];
  wire [AW-1:0] pend_word = pend_ent[EW-1:BW];
  wire quiet = ~(|op_act) & ~clr_v & ~park_v;
  wire pend_flush = pend_v & quiet;

  // ==========================================================================
  // Bank select
  // ==========================================================================
  reg [BK-1:0] sel_act;
  reg [AW-1:0] sel_word[0:BK-1];
  reg [VW-1:0] sel_vi[0:BK-1];
  reg [VW-1:0] sel_vq[0:BK-1];
  reg [BK-1:0] sel_rep;
  reg [BK-1:0] pend_hit;
  integer b;
  integer k;

  // Lanes reach distinct banks after the map stage merged repeats and parked
  // the skip conflict, so an AND-OR select is enough.
  always @* begin
    for (b = 0; b < BK; b = b + 1) begin
      sel_act[b]  = 1'b0;
      sel_word[b] = {AW{1'b0}};
      sel_vi[b]   = {VW{1'b0}};
      sel_vq[b]   = {VW{1'b0}};
      sel_rep[b]  = 1'b0;
      for (k = 0; k < LN; k = k + 1) begin
        if (op_act[k] && (op_ent[k*EW+:BW] == b[BW-1:0])) begin
          sel_act[b]  = 1'b1;
          sel_word[b] = sel_word[b] | op_ent[k*EW+BW+:AW];
          sel_vi[b]   = sel_vi[b] | op_vi[k*VW+:VW];
          sel_vq[b]   = sel_vq[b] | op_vq[k*VW+:VW];
          sel_rep[b]  = sel_rep[b] | op_rep[k];
        end
      end

      // Skipped entry in its free bank
      if (clr_v && (clr_ent[BW-1:0] == b[BW-1:0])) begin
        sel_act[b]  = 1'b1;
        sel_word[b] = sel_word[b] | clr_ent[EW-1:BW];
        sel_rep[b]  = 1'b1;
      end

      // Pending sample joins the next access to its entry
      pend_hit[b] = pend_v && (pend_bank == b[BW-1:0]) && sel_act[b] && (sel_word[b] == pend_word);
      if (pend_hit[b]) begin
        sel_vi[b]  = sel_vi[b] + pend_vi;
        sel_vq[b]  = sel_vq[b] + pend_vq;
        sel_rep[b] = sel_rep[b] | pend_rep;
      end

      // Pending written alone in a cycle without accesses
      if (pend_flush && (pend_bank == b[BW-1:0])) begin
        sel_act[b]  = 1'b1;
        sel_word[b] = pend_word;
        sel_vi[b]   = pend_vi;
        sel_vq[b]   = pend_vq;
        sel_rep[b]  = pend_rep;
      end
    end
  end

  wire pend_done = (|pend_hit) | pend_flush;

  // ==========================================================================
  // Registers
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bk_act <= {BK{1'b0}};
      pend_v <= 1'b0;
    end else begin
      bk_act <= kill ? {BK{1'b0}} : sel_act;
      if (kill) begin
        pend_v <= 1'b0;
      end else if (park_v) begin
        pend_v <= 1'b1;
      end else if (pend_done) begin
        pend_v <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    for (b = 0; b < BK; b = b + 1) begin
      bk_word[b*AW+:AW] <= sel_word[b];
      bk_vi[b*VW+:VW]   <= sel_vi[b];
      bk_vq[b*VW+:VW]   <= sel_vq[b];
    end
    bk_rep <= sel_rep;
    if (park_v) begin
      pend_ent <= park_ent;
      pend_vi  <= park_vi;
      pend_vq  <= park_vq;
      pend_rep <= park_rep;
    end
  end

  assign route_busy = (|op_act) | clr_v | park_v | (|bk_act);

endmodule
