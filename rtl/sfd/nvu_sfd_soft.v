// ============================================================================
// nvu_sfd_soft.v : SFD soft value history and partial sum
// ============================================================================
module nvu_sfd_soft (
    clk,
    rst_n,
    soft_clear,
    hist_shift,
    dec_y,
    soft_wt,
    soft_last,
    soft_scale,
    last_y,
    last_energy,
    soft_pass,
    soft_busy,
    soft_total,
    pick_idx,
    pick_y,
    pre_long,
    pre_y
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_sfd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer HIST = NVU_SFD_SOFT_HIST;
  localparam integer GROUPS = 4;
  localparam integer GROUP_W = NVU_SFD_TERM_W + 2;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;
  input wire soft_clear;
  input wire hist_shift;
  input signed [NVU_SFD_NP_W-1:0] dec_y;
  wire signed [NVU_SFD_NP_W-1:0] dec_y;
  input wire [NVU_SFD_WT_W*HIST-1:0] soft_wt;
  input wire [NVU_SFD_WT_W-1:0] soft_last;
  input wire [NVU_SFD_SCALE_W-1:0] soft_scale;
  input signed [NVU_SFD_NP_W-1:0] last_y;
  wire signed [NVU_SFD_NP_W-1:0] last_y;
  input wire [NVU_SFD_E_W-1:0] last_energy;
  output wire soft_pass;
  output wire soft_busy;
  output signed [NVU_SFD_YSUM_W-1:0] soft_total;
  wire signed [NVU_SFD_YSUM_W-1:0] soft_total;
  input wire [3:0] pick_idx;
  output signed [NVU_SFD_NP_W-1:0] pick_y;
  wire signed [NVU_SFD_NP_W-1:0] pick_y;
  input wire pre_long;
  output signed [NVU_SFD_NP_W-1:0] pre_y;
  wire signed [NVU_SFD_NP_W-1:0] pre_y;

  integer k;

  // Term of one soft value
  function automatic signed [NVU_SFD_TERM_W-1:0] term;
    input [NVU_SFD_WT_W-1:0] kind;
    input signed [NVU_SFD_NP_W-1:0] value;
    reg signed [NVU_SFD_TERM_W-1:0] wide;
    begin
      wide = {value[NVU_SFD_NP_W-1], value};
      case (kind)
        NVU_SFD_WT_POS: term = wide;
        NVU_SFD_WT_NEG: term = -wide;
        NVU_SFD_WT_ABS: term = wide[NVU_SFD_TERM_W-1] ? wide : -wide;
        default:        term = {NVU_SFD_TERM_W{1'b0}};
      endcase
    end
  endfunction

  // ==========================================================================
  // Soft value history, entry 0 the newest
  // ==========================================================================
  // The value leaving the history is kept one symbol longer, because the
  // confirm guard reads the preamble symbol before a 16-symbol SFD.
  reg signed [NVU_SFD_NP_W-1:0] hist_y[0:HIST-1];
  reg signed [NVU_SFD_NP_W-1:0] old_y;
  reg [NVU_SFD_SOFT_LAT-1:0] busy_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < HIST; k = k + 1) hist_y[k] <= {NVU_SFD_NP_W{1'b0}};
      old_y <= {NVU_SFD_NP_W{1'b0}};
    end else if (soft_clear) begin
      for (k = 0; k < HIST; k = k + 1) hist_y[k] <= {NVU_SFD_NP_W{1'b0}};
      old_y <= {NVU_SFD_NP_W{1'b0}};
    end else if (hist_shift) begin
      hist_y[0] <= dec_y;
      for (k = 1; k < HIST; k = k + 1) hist_y[k] <= hist_y[k-1];
      old_y <= hist_y[HIST-1];
    end
  end

  // Soft value of symbol c-S+1 while symbol c is decided
  localparam integer PRE_SHORT = NVU_SFD_MAX / 2 - 2;
  assign pre_y = pre_long ? old_y : hist_y[PRE_SHORT];

  // ==========================================================================
  // Group sums
  // ==========================================================================
  reg signed [NVU_SFD_TERM_W-1:0] terms[0:GROUPS*4-1];
  reg signed [GROUP_W-1:0] group_q[0:GROUPS-1];

  always @(*) begin
    for (k = 0; k < GROUPS * 4; k = k + 1) begin
      if (k < HIST) terms[k] = term(soft_wt[NVU_SFD_WT_W*k+:NVU_SFD_WT_W], hist_y[k]);
      else terms[k] = {NVU_SFD_TERM_W{1'b0}};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < GROUPS; k = k + 1) group_q[k] <= {GROUP_W{1'b0}};
    end else begin
      for (k = 0; k < GROUPS; k = k + 1) begin
        group_q[k] <= ({{2{terms[4*k][NVU_SFD_TERM_W-1]}}, terms[4*k]} +
                       {{2{terms[4*k+1][NVU_SFD_TERM_W-1]}}, terms[4*k+1]}) +
                      ({{2{terms[4*k+2][NVU_SFD_TERM_W-1]}}, terms[4*k+2]} +
                       {{2{terms[4*k+3][NVU_SFD_TERM_W-1]}}, terms[4*k+3]});
      end
    end
  end

  // ==========================================================================
  // Partial sum of the older symbols
  // ==========================================================================
  localparam integer PAD = NVU_SFD_YSUM_W - GROUP_W;
  reg signed [NVU_SFD_YSUM_W-1:0] soft_base;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      soft_base <= {NVU_SFD_YSUM_W{1'b0}};
    end else begin
      soft_base <= ({{PAD{group_q[0][GROUP_W-1]}}, group_q[0]} +
                    {{PAD{group_q[1][GROUP_W-1]}}, group_q[1]}) +
                   ({{PAD{group_q[2][GROUP_W-1]}}, group_q[2]} +
                    {{PAD{group_q[3][GROUP_W-1]}}, group_q[3]});
    end
  end

  // ==========================================================================
  // Test of the newest symbol
  // ==========================================================================
  reg [NVU_SFD_STHR_W-1:0] thr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      thr_q <= {NVU_SFD_STHR_W{1'b0}};
    end else begin
      thr_q <= soft_scale * last_energy;
    end
  end

  wire signed [NVU_SFD_TERM_W-1:0] last_term = term(soft_last, last_y);
  wire signed [NVU_SFD_YSUM_W-1:0] total = soft_base + {
    {(NVU_SFD_YSUM_W - NVU_SFD_TERM_W) {last_term[NVU_SFD_TERM_W-1]}}, last_term
  };
  wire signed [NVU_SFD_SCMP_W-1:0] total_scaled = {
    {(NVU_SFD_SCMP_W - NVU_SFD_YSUM_W - 8) {total[NVU_SFD_YSUM_W-1]}}, total, 8'd0
  };
  wire signed [NVU_SFD_SCMP_W-1:0] thr_ext = {{(NVU_SFD_SCMP_W - NVU_SFD_STHR_W) {1'b0}}, thr_q};

  assign soft_pass  = (total_scaled >= thr_ext);
  assign soft_total = total;

  // Older soft value for the confirm guard
  localparam integer HIST_TOP_I = HIST - 1;
  localparam [3:0] HIST_TOP = HIST_TOP_I[3:0];

  assign pick_y = (pick_idx <= HIST_TOP) ? hist_y[pick_idx] : {NVU_SFD_NP_W{1'b0}};

  // Settling after a history change
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= {NVU_SFD_SOFT_LAT{1'b0}};
    end else begin
      busy_q <= {busy_q[NVU_SFD_SOFT_LAT-2:0], hist_shift | soft_clear};
    end
  end

  assign soft_busy = |busy_q;

endmodule
