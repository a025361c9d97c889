// ============================================================================
// nvu_rfe_dly.v : fixed delay of the front-end stream
// ============================================================================
module nvu_rfe_dly (
    clk,
    rst_n,
    rfe_i,
    rfe_q,
    rfe_valid,
    rfe_cyc,
    cfo_slip,
    cfo_slip_dir,
    cfo_slip_lane,
    rfe_dly_i,
    rfe_dly_q,
    rfe_dly_valid,
    rfe_dly_cyc,
    rfe_dly_slip,
    rfe_dly_slip_dir,
    rfe_dly_slip_lane
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_rfe_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer BUS_W = NVU_LANES * NVU_SMP_W;
  localparam integer WORD_W = 2 * BUS_W + 2 + NVU_LANE_W + 1;
  localparam integer BACK = NVU_RFE_DLY_CYC - 1;
  localparam [NVU_RFE_DLY_AW-1:0] READ_BACK = BACK[NVU_RFE_DLY_AW-1:0];
  localparam [NVU_RFE_DLY_CNT_W-1:0] LAST = BACK[NVU_RFE_DLY_CNT_W-1:0];
  localparam [NVU_CYC_W-1:0] TAG_BACK = BACK[NVU_CYC_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire [BUS_W-1:0] rfe_i;
  input wire [BUS_W-1:0] rfe_q;
  input wire rfe_valid;
  input wire [NVU_CYC_W-1:0] rfe_cyc;
  input wire cfo_slip;
  input wire cfo_slip_dir;
  input wire [NVU_LANE_W-1:0] cfo_slip_lane;
  output wire [BUS_W-1:0] rfe_dly_i;
  output wire [BUS_W-1:0] rfe_dly_q;
  output wire rfe_dly_valid;
  output reg [NVU_CYC_W-1:0] rfe_dly_cyc;
  output wire rfe_dly_slip;
  output wire rfe_dly_slip_dir;
  output wire [NVU_LANE_W-1:0] rfe_dly_slip_lane;

  // ==========================================================================
  // Activity and fill
  // ==========================================================================
  // The buffer keeps running for a full delay after the last valid cycle, so
  // that every word behind the read pointer carries a clear valid bit when it
  // stops. Stopped pointers then resume without stale samples.
  reg [NVU_RFE_DLY_CNT_W-1:0] quiet_q;
  reg [NVU_RFE_DLY_CNT_W-1:0] fill_q;
  reg primed_q;
  reg read_q;
  reg [NVU_RFE_DLY_AW-1:0] wr_addr_q;

  wire busy = rfe_valid | cfo_slip;
  wire ram_en = busy | (quiet_q != LAST + 1'b1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_q   <= {NVU_RFE_DLY_CNT_W{1'b0}};
      fill_q    <= {NVU_RFE_DLY_CNT_W{1'b0}};
      primed_q  <= 1'b0;
      read_q    <= 1'b0;
      wr_addr_q <= {NVU_RFE_DLY_AW{1'b0}};
    end else begin
      if (busy) quiet_q <= {NVU_RFE_DLY_CNT_W{1'b0}};
      else if (ram_en) quiet_q <= quiet_q + 1'b1;

      if (ram_en && !primed_q) begin
        fill_q <= fill_q + 1'b1;
        if (fill_q == LAST) primed_q <= 1'b1;
      end

      read_q <= ram_en;
      if (ram_en) wr_addr_q <= wr_addr_q + 1'b1;
    end
  end

  // ==========================================================================
  // Circular buffer
  // ==========================================================================
  wire [NVU_RFE_DLY_AW-1:0] rd_addr = wr_addr_q - READ_BACK;
  wire [WORD_W-1:0] wr_word = {cfo_slip_lane, cfo_slip_dir, cfo_slip, rfe_valid, rfe_q, rfe_i};
  wire [WORD_W-1:0] rd_word;
  // Port A only writes
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WORD_W-1:0] a_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  nvu_ram_2p #(
      .DEPTH(NVU_RFE_DLY_WORDS),
      .WIDTH(WORD_W),
      .AW   (NVU_RFE_DLY_AW)
  ) u_ram (
      .clk    (clk),
      .a_en   (ram_en),
      .a_we   (1'b1),
      .a_addr (wr_addr_q),
      .a_wdata(wr_word),
      .a_rdata(a_rdata),
      .b_en   (ram_en),
      .b_we   (1'b0),
      .b_addr (rd_addr),
      .b_wdata({WORD_W{1'b0}}),
      .b_rdata(rd_word)
  );

  // ==========================================================================
  // Outputs
  // ==========================================================================
  wire word_live = primed_q & read_q;

  assign rfe_dly_i         = rd_word[0+:BUS_W];
  assign rfe_dly_q         = rd_word[BUS_W+:BUS_W];
  assign rfe_dly_valid     = word_live & rd_word[2*BUS_W];
  assign rfe_dly_slip      = word_live & rd_word[2*BUS_W+1];
  assign rfe_dly_slip_dir  = rfe_dly_slip & rd_word[2*BUS_W+2];
  assign rfe_dly_slip_lane = {NVU_LANE_W{rfe_dly_slip}} & rd_word[2*BUS_W+3+:NVU_LANE_W];

  // The tag runs one per cycle, so it is derived rather than stored
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rfe_dly_cyc <= {NVU_CYC_W{1'b0}};
    end else begin
      rfe_dly_cyc <= rfe_cyc - TAG_BACK;
    end
  end

endmodule
