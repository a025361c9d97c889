// ============================================================================
// nvu_dem_soft.v : soft BPM-BPSK metrics and phase error
// ============================================================================
module nvu_dem_soft (
    clk,
    rst_n,
    flush,
    block_start,
    block_phr,
    block_fast,
    sym_valid,
    sym_end,
    y0_re,
    y0_im,
    y1_re,
    y1_im,
    vit_in_valid,
    vit_in_first,
    vit_in_last,
    vit_in_pos,
    vit_in_pol,
    ph_valid,
    ph_re,
    ph_im
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_dem_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer YW = NVU_DEM_Y_W;
  localparam integer RawW = NVU_DEM_Y_W + 1;
  localparam integer AvgW = NVU_DEM_AVG_W;
  localparam integer SoftW = NVU_DEM_SOFT_W;
  localparam integer ShW = 5;
  localparam [ShW-1:0] SoftLog2 = NVU_DEM_SOFT_LOG2[ShW-1:0];
  localparam [RawW-1:0] SoftMax = NVU_DEM_SOFT_MAX[RawW-1:0];

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire block_start;
  input wire block_phr;
  input wire block_fast;
  input wire sym_valid;
  input wire sym_end;
  input wire [YW-1:0] y0_re;
  input wire [YW-1:0] y0_im;
  input wire [YW-1:0] y1_re;
  input wire [YW-1:0] y1_im;
  output reg vit_in_valid;
  output reg vit_in_first;
  output reg vit_in_last;
  output reg [SoftW-1:0] vit_in_pos;
  output reg [SoftW-1:0] vit_in_pol;
  output reg ph_valid;
  output reg signed [RawW-1:0] ph_re;
  output reg signed [RawW-1:0] ph_im;

  // ==========================================================================
  // Stage 1, position decision
  // ==========================================================================
  wire signed [RawW-1:0] re0 = {y0_re[YW-1], y0_re};
  wire signed [RawW-1:0] re1 = {y1_re[YW-1], y1_re};
  wire        [RawW-1:0] mag0 = re0[RawW-1] ? -re0 : re0;
  wire        [RawW-1:0] mag1 = re1[RawW-1] ? -re1 : re1;
  wire                   take1 = mag1 > mag0;

  reg                    sym1_q;
  reg                    first1_q;
  reg                    last1_q;
  reg signed  [RawW-1:0] pos1_q;
  reg signed  [RawW-1:0] pol1_q;
  reg signed  [RawW-1:0] err1_q;
  reg         [AvgW-1:0] amp1_q;
  reg                    first_pend_q;
  reg                    init_pend_q;
  reg                    init1_q;

  wire signed [RawW-1:0] sel_re = take1 ? re1 : re0;
  wire signed [RawW-1:0] sel_im = take1 ? {y1_im[YW-1], y1_im} : {y0_im[YW-1], y0_im};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym1_q       <= 1'b0;
      first1_q     <= 1'b0;
      last1_q      <= 1'b0;
      pos1_q       <= {RawW{1'b0}};
      pol1_q       <= {RawW{1'b0}};
      err1_q       <= {RawW{1'b0}};
      amp1_q       <= {AvgW{1'b0}};
      first_pend_q <= 1'b0;
      init_pend_q  <= 1'b0;
      init1_q      <= 1'b0;
    end else if (flush) begin
      sym1_q       <= 1'b0;
      first1_q     <= 1'b0;
      last1_q      <= 1'b0;
      first_pend_q <= 1'b0;
      init_pend_q  <= 1'b0;
      init1_q      <= 1'b0;
    end else begin
      sym1_q   <= sym_valid;
      first1_q <= sym_valid & first_pend_q;
      init1_q  <= sym_valid & init_pend_q;
      last1_q  <= sym_valid & sym_end;
      if (block_start) first_pend_q <= 1'b1;
      else if (sym_valid) first_pend_q <= 1'b0;
      if (block_start & block_phr) init_pend_q <= 1'b1;
      else if (sym_valid) init_pend_q <= 1'b0;
      if (sym_valid) begin
        pos1_q <= $signed(mag1) - $signed(mag0);
        pol1_q <= -sel_re;
        err1_q <= sel_re[RawW-1] ? -sel_im : sel_im;
        amp1_q <= take1 ? mag1[AvgW-1:0] : mag0[AvgW-1:0];
      end
    end
  end

  // ==========================================================================
  // Stage 2, scaling against the running amplitude
  // ==========================================================================
  reg [AvgW-1:0] avg_q;
  wire [AvgW-1:0] avg_use = init1_q ? amp1_q : avg_q;
  reg [ShW-1:0] lead;
  integer b;

  always @(*) begin
    lead = {ShW{1'b0}};
    for (b = 0; b < AvgW; b = b + 1) begin
      if (avg_use[b]) lead = b[ShW-1:0];
    end
  end

  wire [ShW-1:0] soft_sh = (lead > SoftLog2) ? lead - SoftLog2 : {ShW{1'b0}};

  function automatic [SoftW-1:0] soften;
    input signed [RawW-1:0] raw;
    input [ShW-1:0] sh;
    reg [ RawW-1:0] mag;
    reg [ RawW-1:0] scaled;
    reg [SoftW-1:0] lim;
    begin
      mag = raw[RawW-1] ? -raw : raw;
      scaled = mag >> sh;
      lim = (scaled > SoftMax) ? SoftMax[SoftW-1:0] : scaled[SoftW-1:0];
      soften = raw[RawW-1] ? -lim : lim;
    end
  endfunction

  // ==========================================================================
  // Pair queue
  // ==========================================================================
  // With hopping or a SKIP slip at 27.2 Mb/s two symbols can end fewer than 16 samples apart,
  // so pairs can come in consecutive cycles. They queue here and leave at most one every
  // second cycle. A pair waits at most two cycles, so two entries are enough.
  localparam integer PairW = 2 + 2 * SoftW;

  reg [1:0] queue_n_q;
  reg [PairW-1:0] queue0_q;
  reg [PairW-1:0] queue1_q;
  wire [PairW-1:0] pair_new = {first1_q, last1_q, soften(pos1_q, soft_sh), soften(pol1_q, soft_sh)};
  wire queue_any = (queue_n_q != 2'd0);
  wire issue = ~vit_in_valid & (queue_any | sym1_q);
  wire pop = issue & queue_any;
  wire push = sym1_q & ~(issue & ~queue_any);
  wire [PairW-1:0] pair_out = queue_any ? queue0_q : pair_new;

  wire signed [AvgW:0] avg_step = $signed({1'b0, amp1_q}) - $signed({1'b0, avg_q});
  // The average never goes negative, so its sign bit is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [AvgW:0] avg_next = $signed({1'b0, avg_q}) + (avg_step >>> NVU_DEM_AVG_SHIFT);
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      avg_q        <= {AvgW{1'b0}};
      vit_in_valid <= 1'b0;
      vit_in_first <= 1'b0;
      vit_in_last  <= 1'b0;
      vit_in_pos   <= {SoftW{1'b0}};
      vit_in_pol   <= {SoftW{1'b0}};
      queue_n_q    <= 2'd0;
      queue0_q     <= {PairW{1'b0}};
      queue1_q     <= {PairW{1'b0}};
      ph_valid     <= 1'b0;
      ph_re        <= {RawW{1'b0}};
      ph_im        <= {RawW{1'b0}};
    end else if (flush) begin
      avg_q        <= {AvgW{1'b0}};
      vit_in_valid <= 1'b0;
      vit_in_first <= 1'b0;
      vit_in_last  <= 1'b0;
      queue_n_q    <= 2'd0;
      ph_valid     <= 1'b0;
    end else begin
      ph_valid <= sym1_q;

      // The burst at 27.2 Mb/s has a quarter of the chips, so the average follows at once.
      if (block_start & block_fast) avg_q <= avg_q >> 2;
      else if (sym1_q) begin
        if (init1_q) avg_q <= amp1_q;
        else avg_q <= avg_next[AvgW-1:0];
      end

      if (sym1_q) begin
        ph_re <= pol1_q[RawW-1] ? -pol1_q : pol1_q;
        ph_im <= err1_q;
      end

      // Pair to the decoder
      vit_in_valid <= issue;
      vit_in_first <= issue & pair_out[PairW-1];
      vit_in_last  <= issue & pair_out[PairW-2];
      if (issue) {vit_in_pos, vit_in_pol} <= pair_out[2*SoftW-1:0];

      case ({
        push, pop
      })
        2'b10: begin
          if (queue_n_q == 2'd0) queue0_q <= pair_new;
          else queue1_q <= pair_new;
          queue_n_q <= queue_n_q + 2'd1;
        end
        2'b01: begin
          queue0_q  <= queue1_q;
          queue_n_q <= queue_n_q - 2'd1;
        end
        2'b11: begin
          queue0_q <= (queue_n_q == 2'd2) ? queue1_q : pair_new;
          queue1_q <= pair_new;
        end
        default: ;
      endcase
    end
  end

endmodule
