// ============================================================================
// nvu_cfo_time.v : delayed time and slip count, STS sums
// ============================================================================
module nvu_cfo_time (
    clk,
    rst_n,
    time_begin,
    time_restart,
    cfo_slip,
    cfo_slip_dir,
    res_ref_take,
    res_mark_take,
    res_mark_skip,
    res_sts_clear,
    res_sts_take,
    time_last,
    slips_last,
    time_sts_sum,
    time_sts_slips,
    time_mark,
    time_mark_slips,
    time_mark_seen
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_rfe_defs.vh"
  `include "nvu_sfd_defs.vh"
  `include "nvu_cfo_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer T_W = NVU_CFO_CNT_W;
  localparam integer K_W = NVU_CFO_SLIP_CNT_W;
  localparam integer ST_W = NVU_CFO_DRIFT_ST_W;
  localparam integer SK_W = NVU_CFO_DRIFT_SK_W;
  localparam integer WAIT_W = 7;
  localparam integer WAIT_BACK = NVU_RFE_DLY_CYC - 2;
  localparam [WAIT_W-1:0] WAIT_START = WAIT_BACK[WAIT_W-1:0];
  localparam [T_W-1:0] T_FULL = {T_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire time_begin;
  input wire time_restart;
  input wire cfo_slip;
  input wire cfo_slip_dir;
  input wire res_ref_take;
  input wire res_mark_take;
  input wire res_mark_skip;
  input wire res_sts_clear;
  input wire res_sts_take;
  output reg [T_W-1:0] time_last;
  output reg [K_W-1:0] slips_last;
  output reg [ST_W-1:0] time_sts_sum;
  output reg [SK_W-1:0] time_sts_slips;
  output reg [T_W-1:0] time_mark;
  output reg [K_W-1:0] time_mark_slips;
  output reg time_mark_seen;

  // ==========================================================================
  // Cycles since the reference capture
  // ==========================================================================
  reg [T_W-1:0] time_q;
  reg time_run_q;

  wire [T_W-1:0] time_now = res_ref_take ? {T_W{1'b0}} : time_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_q     <= {T_W{1'b0}};
      time_last  <= {T_W{1'b0}};
      time_run_q <= 1'b0;
    end else begin
      time_last <= time_now;
      if (time_begin) begin
        time_q     <= {T_W{1'b0}};
        time_run_q <= 1'b0;
      end else if (res_ref_take) begin
        time_q     <= {{(T_W - 1) {1'b0}}, 1'b1};
        time_run_q <= 1'b1;
      end else if (time_run_q && time_q != T_FULL) begin
        time_q <= time_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Slip count on the delayed stream
  // ==========================================================================
  // Slips are at least 256 cycles apart, so one slip at a time is on its way
  // through the 96-cycle delay.
  reg wait_q;
  reg wait_dir_q;
  reg [WAIT_W-1:0] wait_cnt_q;
  reg signed [K_W-1:0] slips_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q     <= 1'b0;
      wait_dir_q <= 1'b0;
      wait_cnt_q <= {WAIT_W{1'b0}};
      slips_q    <= {K_W{1'b0}};
      slips_last <= {K_W{1'b0}};
    end else if (time_begin) begin
      wait_q     <= 1'b0;
      slips_q    <= {K_W{1'b0}};
      slips_last <= {K_W{1'b0}};
    end else begin
      slips_last <= slips_q;
      if (cfo_slip) begin
        wait_q     <= 1'b1;
        wait_dir_q <= cfo_slip_dir;
        wait_cnt_q <= WAIT_START;
      end else if (wait_q && wait_cnt_q != {WAIT_W{1'b0}}) begin
        wait_cnt_q <= wait_cnt_q - 1'b1;
      end else if (wait_q) begin
        wait_q  <= 1'b0;
        slips_q <= (wait_dir_q == NVU_SLIP_REPEAT) ? slips_q + 1'b1 : slips_q - 1'b1;
      end
    end
  end

  // ==========================================================================
  // STS sums and the RMARKER
  // ==========================================================================
  wire [ST_W-1:0] time_now_ext = {{(ST_W - T_W) {1'b0}}, time_now};
  wire signed [SK_W-1:0] slips_now_ext = {{(SK_W - K_W) {slips_q[K_W-1]}}, slips_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_sts_sum   <= {ST_W{1'b0}};
      time_sts_slips <= {SK_W{1'b0}};
    end else if (res_sts_clear) begin
      time_sts_sum   <= {ST_W{1'b0}};
      time_sts_slips <= {SK_W{1'b0}};
    end else if (res_sts_take) begin
      time_sts_sum   <= time_sts_sum + time_now_ext;
      time_sts_slips <= $signed(time_sts_slips) + slips_now_ext;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_mark       <= {T_W{1'b0}};
      time_mark_slips <= {K_W{1'b0}};
      time_mark_seen  <= 1'b0;
    end else if (time_begin || time_restart) begin
      time_mark       <= {T_W{1'b0}};
      time_mark_slips <= {K_W{1'b0}};
      time_mark_seen  <= 1'b0;
    end else if (res_mark_take) begin
      time_mark       <= time_now;
      time_mark_slips <= res_mark_skip ? slips_q - 1'b1 : slips_q;
      time_mark_seen  <= 1'b1;
    end
  end

endmodule
