// ============================================================================
// nvu_tx_sts.v : STS pulse placement for the transmitter
// ============================================================================
module nvu_tx_sts (
    clk,
    rst_n,
    seq_abort,
    cfg_prf,
    cfg_sts_segs,
    sts_mark,
    sts_mark_ofs,
    sts_tx_bits,
    sts_pulse,
    tx_sts_take
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_tx_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire seq_abort;
  input wire cfg_prf;
  input wire [NVU_STSSEG_W-1:0] cfg_sts_segs;
  input wire sts_mark;
  input wire [NVU_LANE_W:0] sts_mark_ofs;
  input wire [1:0] sts_tx_bits;
  output wire [NVU_LANES*NVU_PULSE_W-1:0] sts_pulse;
  output wire [1:0] tx_sts_take;

  // ==========================================================================
  // Segment position
  // ==========================================================================
  // act_q is the offset of lane 0 from the start of the current active part.
  localparam integer AW = NVU_TX_STS_POS_W;
  localparam signed [AW-1:0] ACTIVE = NVU_STS_ACTIVE[AW-1:0];
  localparam signed [AW-1:0] SEG_LEN = NVU_TX_STS_SEG_LEN[AW-1:0];
  localparam signed [AW-1:0] SWITCH = NVU_TX_STS_SWITCH[AW-1:0];
  localparam signed [AW-1:0] LEAD = NVU_TX_STS_LEAD[AW-1:0];

  reg active_q;
  reg p4_q;
  reg [2:0] segs_left_q;
  reg signed [AW-1:0] act_q;

  wire signed [AW-1:0] act_step = act_q + 8;
  wire signed [AW-1:0] mark_ext = {
    {(AW - NVU_LANE_W - 1) {sts_mark_ofs[NVU_LANE_W]}}, sts_mark_ofs
  };

  reg [2:0] segs;

  always @(*) begin
    case (cfg_sts_segs)
      NVU_STS_ONE:  segs = 3'd1;
      NVU_STS_TWO:  segs = 3'd2;
      NVU_STS_FOUR: segs = 3'd4;
      default:      segs = 3'd0;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q    <= 1'b0;
      p4_q        <= 1'b0;
      segs_left_q <= 3'd0;
      act_q       <= {AW{1'b0}};
    end else if (seq_abort) begin
      active_q <= 1'b0;
    end else if (sts_mark) begin
      active_q    <= (segs != 3'd0);
      p4_q        <= cfg_prf;
      segs_left_q <= segs;
      act_q       <= mark_ext + LEAD;
    end else if (active_q) begin
      if (act_step >= SWITCH) begin
        act_q       <= act_step - SEG_LEN;
        segs_left_q <= segs_left_q - 1'b1;
        active_q    <= (segs_left_q != 3'd1);
      end else begin
        act_q <= act_step;
      end
    end
  end

  // ==========================================================================
  // Pulses of the cycle
  // ==========================================================================
  wire [NVU_LANES-1:0] fire;
  wire [NVU_LANES-1:0] second;

  genvar lane;
  generate
    for (lane = 0; lane < NVU_LANES; lane = lane + 1) begin : g_lane
      wire signed [AW-1:0] offset = act_q + lane;
      wire on_grid = p4_q ? (offset[1:0] == 2'b00) : (offset[2:0] == 3'b000);

      assign fire[lane] = active_q & on_grid & (offset >= 0) & (offset < ACTIVE);

      // At most two pulses per cycle, so any earlier pulse makes this the second
      if (lane == 0) begin : g_first
        assign second[lane] = 1'b0;
      end else begin : g_later
        assign second[lane] = |fire[lane-1:0];
      end

      assign sts_pulse[lane*NVU_PULSE_W+:NVU_PULSE_W] =
          fire[lane] ? {sts_tx_bits[second[lane]], 1'b1} : NVU_TERN_ZERO;
    end
  endgenerate

  assign tx_sts_take = {1'b0, |fire} + {1'b0, |(fire & second)};

endmodule
