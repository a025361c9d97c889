// ============================================================================
// cir_banks_fv.sv : bank arbitration keeps every sample, small size
// ============================================================================
module cir_banks_fv (
    input wire       clk,
    input wire [1:0] op_act,
    input wire [5:0] op_ent,
    input wire [5:0] op_vi,
    input wire [5:0] op_vq,
    input wire [1:0] op_rep,
    input wire       clr_v,
    input wire [2:0] clr_ent,
    input wire       park_v,
    input wire [2:0] park_ent,
    input wire [2:0] park_vi,
    input wire [2:0] park_vq,
    input wire       park_rep,
    input wire       dsp_mode,
    input wire [1:0] dsp_word
);

  // Two lanes, two banks of four words, eight entries, 3-bit operation
  // values and 8-bit sums that cannot saturate within the proof depth
  localparam integer VW = 3;
  localparam integer DW = 8;

  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  // ==========================================================================
  // Design under proof
  // ==========================================================================
  wire [     1:0] bk_act;
  wire [     3:0] bk_word;
  wire [     5:0] bk_vi;
  wire [     5:0] bk_vq;
  wire [     1:0] bk_rep;
  wire            pend_v;
  wire            route_busy;
  wire [     1:0] bank_busy;
  wire [     1:0] bank_sat;
  wire [2*DW-1:0] rd_data    [0:1];

  nvu_cir_route #(
      .LANES (2),
      .BANK_W(1),
      .ENT_W (3),
      .VAL_W (VW)
  ) u_route (
      .clk       (clk),
      .rst_n     (rst_n),
      .kill      (1'b0),
      .op_act    (op_act),
      .op_ent    (op_ent),
      .op_vi     (op_vi),
      .op_vq     (op_vq),
      .op_rep    (op_rep),
      .clr_v     (clr_v),
      .clr_ent   (clr_ent),
      .park_v    (park_v),
      .park_ent  (park_ent),
      .park_vi   (park_vi),
      .park_vq   (park_vq),
      .park_rep  (park_rep),
      .bk_act    (bk_act),
      .bk_word   (bk_word),
      .bk_vi     (bk_vi),
      .bk_vq     (bk_vq),
      .bk_rep    (bk_rep),
      .pend_v    (pend_v),
      .route_busy(route_busy)
  );

  genvar gb;
  generate
    for (gb = 0; gb < 2; gb = gb + 1) begin : g_bank
      wire [2*DW-1:0] unused_b;
      nvu_cir_bank #(
          .AW   (2),
          .DEPTH(4),
          .DW   (DW),
          .VW   (VW)
      ) u_bank (
          .clk       (clk),
          .rst_n     (rst_n),
          .op_act    (bk_act[gb]),
          .op_word   (bk_word[gb*2+:2]),
          .op_vi     (bk_vi[gb*VW+:VW]),
          .op_vq     (bk_vq[gb*VW+:VW]),
          .op_rep    (bk_rep[gb]),
          .dsp_mode  (dsp_mode),
          .dsp_rd    (dsp_mode),
          .dsp_a_word(dsp_word),
          .dsp_b_word(dsp_word),
          .dsp_a_data(rd_data[gb]),
          .dsp_b_data(unused_b),
          .bank_busy (bank_busy[gb]),
          .bank_sat  (bank_sat[gb])
      );
    end
  endgenerate

  // ==========================================================================
  // Reference: every operation lands in its entry at once
  // ==========================================================================
  reg [2*DW-1:0] ref_mem        [0:7];
  reg [     7:0] touched = 8'd0;

  function [2*DW-1:0] add_op;
    input [2*DW-1:0] old;
    input rep;
    input [VW-1:0] vi;
    input [VW-1:0] vq;
    reg [2*DW-1:0] base;
    begin
      base = rep ? {2 * DW{1'b0}} : old;
      add_op[DW-1:0] = base[DW-1:0] + {{(DW - VW) {vi[VW-1]}}, vi};
      add_op[2*DW-1:DW] = base[2*DW-1:DW] + {{(DW - VW) {vq[VW-1]}}, vq};
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (op_act[0]) begin
        ref_mem[op_ent[2:0]] <= add_op(ref_mem[op_ent[2:0]], op_rep[0], op_vi[2:0], op_vq[2:0]);
        touched[op_ent[2:0]] <= 1'b1;
      end
      if (op_act[1]) begin
        ref_mem[op_ent[5:3]] <= add_op(ref_mem[op_ent[5:3]], op_rep[1], op_vi[5:3], op_vq[5:3]);
        touched[op_ent[5:3]] <= 1'b1;
      end
      if (clr_v) begin
        ref_mem[clr_ent] <= {2 * DW{1'b0}};
        touched[clr_ent] <= 1'b1;
      end
      if (park_v) begin
        ref_mem[park_ent] <= add_op(ref_mem[park_ent], park_rep, park_vi, park_vq);
        touched[park_ent] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // What the map stage and the control guarantee
  // ==========================================================================
  wire inputs = (|op_act) | clr_v | park_v;

  always @* begin
    if (!rst_n) begin
      assume (!inputs && !dsp_mode);
    end
    // Lanes of one cycle use distinct banks, the skipped entry a free one
    if (op_act[0] && op_act[1]) begin
      assume (op_ent[0] != op_ent[3]);
    end
    if (clr_v && op_act[0]) begin
      assume (clr_ent[0] != op_ent[0]);
    end
    if (clr_v && op_act[1]) begin
      assume (clr_ent[0] != op_ent[3]);
    end
    // The parked sample has an entry of its own in its cycle
    if (park_v) begin
      assume (!pend_v);
      assume (!(op_act[0] && (park_ent == op_ent[2:0])));
      assume (!(op_act[1] && (park_ent == op_ent[5:3])));
      assume (!(clr_v && (park_ent == clr_ent)));
      assume (park_rep == !touched[park_ent]);
    end
    // The first access to an entry since the start writes, later ones add
    if (op_act[0]) begin
      assume (op_rep[0] == !touched[op_ent[2:0]]);
    end
    if (op_act[1]) begin
      assume (op_rep[1] == !touched[op_ent[5:3]]);
    end
    if (clr_v) begin
      assume (!touched[clr_ent]);
    end
    // Samples lie in [-1, 1], as 10-bit samples leave headroom in the 12-bit
    // operation value for a merged pair
    assume ((op_vi[2] == op_vi[1]) && (op_vi[5] == op_vi[4]));
    assume ((op_vi[2:0] != 3'b110) && (op_vi[5:3] != 3'b110) && (park_vi != 3'b110));
    assume (park_vi[2] == park_vi[1]);
    // Q carries the negated I sample, so a swap or a shared adder shows
    assume (op_vq[2:0] == -op_vi[2:0]);
    assume (op_vq[5:3] == -op_vi[5:3]);
    assume (park_vq == -park_vi);
    // Despreading reads drained banks only
    if (dsp_mode) begin
      assume (!inputs && !route_busy && !pend_v && (bank_busy == 2'd0));
    end
  end

  // ==========================================================================
  // Read back: every entry holds the sum of its samples
  // ==========================================================================
  reg            chk_v = 1'b0;
  reg [     1:0] chk_word;
  reg [2*DW-1:0] exp_0;
  reg [2*DW-1:0] exp_1;
  reg            known_0;
  reg            known_1;

  always @(posedge clk) begin
    chk_v    <= rst_n && dsp_mode;
    chk_word <= dsp_word;
    exp_0    <= ref_mem[{dsp_word, 1'b0}];
    exp_1    <= ref_mem[{dsp_word, 1'b1}];
    known_0  <= touched[{dsp_word, 1'b0}];
    known_1  <= touched[{dsp_word, 1'b1}];
  end

  always @(posedge clk) begin
    if (rst_n && chk_v) begin
      if (known_0) begin
        assert (rd_data[0] == exp_0);
      end
      if (known_1) begin
        assert (rd_data[1] == exp_1);
      end
    end
  end

endmodule
