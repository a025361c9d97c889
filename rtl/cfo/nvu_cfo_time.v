// ============================================================================
// nvu_cfo_time.v : time and slip sums of the accumulated cycles
// ============================================================================
module nvu_cfo_time (
    clk,
    rst_n,
    time_begin,
    cfo_slip,
    cfo_slip_dir,
    res_ref_take,
    res_mark_take,
    res_pre_clear,
    res_pre_take,
    res_ring_push,
    res_sts_clear,
    res_sts_take,
    res_wt_load,
    res_wt_step,
    res_wt_index,
    res_wt_loss,
    time_pre_sum,
    time_pre_slips,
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
  localparam integer SYM_ST_W = T_W + NVU_CFO_SYM_CNT_W;
  localparam integer SYM_SK_W = K_W + NVU_CFO_SYM_CNT_W;
  localparam integer WAIT_W = 7;
  localparam integer WAIT_BACK = NVU_RFE_DLY_CYC - 2;
  localparam [WAIT_W-1:0] WAIT_START = WAIT_BACK[WAIT_W-1:0];
  localparam [T_W-1:0] T_FULL = {T_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire time_begin;
  input wire cfo_slip;
  input wire cfo_slip_dir;
  input wire res_ref_take;
  input wire res_mark_take;
  input wire res_pre_clear;
  input wire res_pre_take;
  input wire res_ring_push;
  input wire res_sts_clear;
  input wire res_sts_take;
  input wire res_wt_load;
  input wire res_wt_step;
  input wire [3:0] res_wt_index;
  input wire [1:0] res_wt_loss;
  output reg [ST_W:0] time_pre_sum;
  output reg [SK_W:0] time_pre_slips;
  output reg [ST_W-1:0] time_sts_sum;
  output reg [SK_W-1:0] time_sts_slips;
  output reg [T_W-1:0] time_mark;
  output reg [K_W-1:0] time_mark_slips;
  output reg time_mark_seen;

  integer i;

  // ==========================================================================
  // Cycles since the reference capture
  // ==========================================================================
  reg [T_W-1:0] time_q;
  reg [T_W-1:0] time_prev_q;
  reg time_run_q;

  wire [T_W-1:0] time_now = res_ref_take ? {T_W{1'b0}} : time_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_q      <= {T_W{1'b0}};
      time_prev_q <= {T_W{1'b0}};
      time_run_q  <= 1'b0;
    end else begin
      time_prev_q <= time_now;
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
  reg signed [K_W-1:0] slips_prev_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q       <= 1'b0;
      wait_dir_q   <= 1'b0;
      wait_cnt_q   <= {WAIT_W{1'b0}};
      slips_q      <= {K_W{1'b0}};
      slips_prev_q <= {K_W{1'b0}};
    end else if (time_begin) begin
      wait_q       <= 1'b0;
      slips_q      <= {K_W{1'b0}};
      slips_prev_q <= {K_W{1'b0}};
    end else begin
      slips_prev_q <= slips_q;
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
  // Preamble sums and the last symbols
  // ==========================================================================
  reg [ST_W-1:0] pre_sum_q;
  reg signed [SK_W-1:0] pre_slips_q;
  reg [SYM_ST_W-1:0] ring_sum[0:NVU_SFD_MAX-1];
  reg signed [SYM_SK_W-1:0] ring_slips[0:NVU_SFD_MAX-1];

  wire [ST_W-1:0] time_prev_ext = {{(ST_W - T_W) {1'b0}}, time_prev_q};
  wire signed [SK_W-1:0] slips_prev_ext = {{(SK_W - K_W) {slips_prev_q[K_W-1]}}, slips_prev_q};
  wire [SYM_ST_W-1:0] time_sym_ext = {{(SYM_ST_W - T_W) {1'b0}}, time_prev_q};
  wire signed [SYM_SK_W-1:0] slips_sym_ext = {
    {(SYM_SK_W - K_W) {slips_prev_q[K_W-1]}}, slips_prev_q
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_sum_q   <= {ST_W{1'b0}};
      pre_slips_q <= {SK_W{1'b0}};
    end else if (res_pre_clear) begin
      pre_sum_q   <= {ST_W{1'b0}};
      pre_slips_q <= {SK_W{1'b0}};
    end else if (res_pre_take) begin
      pre_sum_q   <= pre_sum_q + time_prev_ext;
      pre_slips_q <= pre_slips_q + slips_prev_ext;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < NVU_SFD_MAX; i = i + 1) begin
        ring_sum[i]   <= {SYM_ST_W{1'b0}};
        ring_slips[i] <= {SYM_SK_W{1'b0}};
      end
    end else if (res_pre_clear) begin
      for (i = 0; i < NVU_SFD_MAX; i = i + 1) begin
        ring_sum[i]   <= {SYM_ST_W{1'b0}};
        ring_slips[i] <= {SYM_SK_W{1'b0}};
      end
    end else if (res_ring_push) begin
      for (i = 1; i < NVU_SFD_MAX; i = i + 1) begin
        ring_sum[i]   <= ring_sum[i-1];
        ring_slips[i] <= ring_slips[i-1];
      end
      ring_sum[0]   <= res_pre_take ? time_sym_ext : {SYM_ST_W{1'b0}};
      ring_slips[0] <= res_pre_take ? slips_sym_ext : {SYM_SK_W{1'b0}};
    end else if (res_pre_take) begin
      ring_sum[0]   <= ring_sum[0] + time_sym_ext;
      ring_slips[0] <= ring_slips[0] + slips_sym_ext;
    end
  end

  // ==========================================================================
  // Weighted sums, one history entry per cycle
  // ==========================================================================
  wire [SYM_ST_W-1:0] entry_sum = ring_sum[res_wt_index];
  wire signed [SYM_SK_W-1:0] entry_slips = ring_slips[res_wt_index];
  wire signed [ST_W:0] entry_sum_ext = {{(ST_W + 1 - SYM_ST_W) {1'b0}}, entry_sum};
  wire signed [SK_W:0] entry_slips_ext = {
    {(SK_W + 1 - SYM_SK_W) {entry_slips[SYM_SK_W-1]}}, entry_slips
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_pre_sum   <= {(ST_W + 1) {1'b0}};
      time_pre_slips <= {(SK_W + 1) {1'b0}};
    end else if (time_begin) begin
      time_pre_sum   <= {(ST_W + 1) {1'b0}};
      time_pre_slips <= {(SK_W + 1) {1'b0}};
    end else if (res_wt_load) begin
      time_pre_sum   <= {1'b0, pre_sum_q};
      time_pre_slips <= {pre_slips_q[SK_W-1], pre_slips_q};
    end else if (res_wt_step) begin
      case (res_wt_loss)
        2'd2: begin
          time_pre_sum   <= $signed(time_pre_sum) - (entry_sum_ext <<< 1);
          time_pre_slips <= $signed(time_pre_slips) - (entry_slips_ext <<< 1);
        end
        2'd1: begin
          time_pre_sum   <= $signed(time_pre_sum) - entry_sum_ext;
          time_pre_slips <= $signed(time_pre_slips) - entry_slips_ext;
        end
        default: ;
      endcase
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
    end else if (time_begin) begin
      time_mark       <= {T_W{1'b0}};
      time_mark_slips <= {K_W{1'b0}};
      time_mark_seen  <= 1'b0;
    end else if (res_mark_take) begin
      time_mark       <= time_now;
      time_mark_slips <= slips_q;
      time_mark_seen  <= 1'b1;
    end
  end

endmodule
