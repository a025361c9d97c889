// ============================================================================
// nvu_cfo_width.v : smear width from the residual variance
// ============================================================================
module nvu_cfo_width (
    clk,
    rst_n,
    width_flush,
    width_go,
    width_count,
    width_sum,
    width_square,
    width_busy,
    width_done,
    width_value
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_cfo_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CNT_W = NVU_CFO_CNT_W;
  localparam integer SUM_W = NVU_CFO_SUM_W;
  localparam integer SQ_W = NVU_CFO_WT_SQ_W;
  localparam integer RAD_W = NVU_CFO_RAD_W;
  localparam integer ROOT_W = NVU_CFO_ROOT_W;
  localparam integer REM_W = ROOT_W + 2;
  localparam integer NUM_W = ROOT_W + 1;
  localparam integer DEN_W = CNT_W + 4;
  localparam integer DIG_W = NVU_CFO_WIDTH_DIGIT;
  localparam integer MUL_W = SUM_W;
  localparam integer QUO_W = NVU_CFO_SPAN_W;

  localparam [2:0] PH_IDLE = 3'd0;
  localparam [2:0] PH_PROD = 3'd1;
  localparam [2:0] PH_ROOT = 3'd2;
  localparam [2:0] PH_DIV = 3'd3;
  localparam [2:0] PH_WRITE = 3'd4;

  localparam integer COUNT_DIGITS = CNT_W / DIG_W;
  localparam integer SUM_DIGITS = MUL_W / DIG_W;
  localparam integer PROD_STEPS = COUNT_DIGITS + SUM_DIGITS;
  localparam integer COUNT_STEPS = COUNT_DIGITS - 1;
  localparam integer ROOT_STEPS = ROOT_W - 1;
  localparam [5:0] PROD_LAST = PROD_STEPS[5:0];
  localparam [5:0] COUNT_LAST = COUNT_STEPS[5:0];
  localparam [5:0] ROOT_LAST = ROOT_STEPS[5:0];
  localparam [5:0] DIV_LAST = QUO_W[5:0];

  input wire clk;
  input wire rst_n;
  input wire width_flush;
  input wire width_go;
  input wire [CNT_W:0] width_count;
  input wire [SUM_W-1:0] width_sum;
  input wire [SQ_W-1:0] width_square;
  output wire width_busy;
  output wire width_done;
  output wire [NVU_CFO_SPAN_W-1:0] width_value;

  reg [2:0] phase_q;
  reg [5:0] step_q;
  reg zero_q;
  reg [CNT_W-1:0] count_q;
  reg [MUL_W-1:0] magnitude_q;
  reg [MUL_W-1:0] digits_q;
  reg [RAD_W-1:0] multiplicand_q;
  reg [RAD_W-1:0] partial_q;
  reg partial_sub_q;
  reg [RAD_W-1:0] rad_q;
  reg [REM_W-1:0] rem_q;
  reg [ROOT_W-1:0] root_q;
  reg sat_q;
  reg [DEN_W-1:0] div_rem_q;
  reg [QUO_W-1:0] quot_q;

  // ==========================================================================
  // Load
  // ==========================================================================
  wire go_count_bad = width_count[CNT_W] | (width_count == {(CNT_W + 1) {1'b0}});
  wire go_square_bad = width_square[SQ_W-1];
  wire [SUM_W-1:0] go_magnitude = width_sum[SUM_W-1] ? -width_sum : width_sum;

  // Both multiplicands carry the factor 12, so the products sum to 12 V
  wire [RAD_W-1:0] go_square = {{(RAD_W - SQ_W + 1) {1'b0}}, width_square[SQ_W-2:0]};
  wire [RAD_W-1:0] go_square_12 = (go_square << 3) + (go_square << 2);
  wire [RAD_W-1:0] magnitude_ext = {{(RAD_W - MUL_W) {1'b0}}, magnitude_q};
  wire [RAD_W-1:0] magnitude_12 = (magnitude_ext << 3) + (magnitude_ext << 2);

  // ==========================================================================
  // Products, one 2-bit digit per cycle
  // ==========================================================================
  // The partial product is registered before it is added into 12 V, so the
  // last digit is added one step after it is formed. A partial of S^2 is
  // registered inverted and its carry-in completes the subtraction.
  wire count_phase = (step_q <= COUNT_LAST);
  // The multiplicand never reaches the top digit, so the product fits 12 V
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RAD_W+DIG_W-1:0] partial = multiplicand_q * digits_q[DIG_W-1:0];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [RAD_W-1:0] rad_next = rad_q + partial_q + {{(RAD_W - 1) {1'b0}}, partial_sub_q};
  wire switch_operand = (step_q == COUNT_LAST);

  // ==========================================================================
  // Root, two radicand bits per cycle
  // ==========================================================================
  wire rad_empty = rad_q[RAD_W-1] | (rad_q == {RAD_W{1'b0}});
  wire [REM_W+1:0] rem_shift = {rem_q, rad_q[RAD_W-1:RAD_W-2]};
  wire [REM_W+1:0] trial = {2'b00, root_q, 2'b01};
  wire root_ge = (rem_shift >= trial);
  // The remainder never exceeds twice the root, so its top bits stay clear
  /* verilator lint_off UNUSEDSIGNAL */
  wire [REM_W+1:0] rem_diff = rem_shift - trial;
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Divide by 16 n, rounded half up
  // ==========================================================================
  wire [NUM_W-1:0] numerator = {1'b0, root_q} + {{(NUM_W - CNT_W - 3) {1'b0}}, count_q, 3'b000};
  wire [DEN_W-1:0] denominator = {count_q, 4'b0000};
  wire [NUM_W-QUO_W-1:0] num_head = numerator[NUM_W-1:QUO_W];
  wire num_sat = ({{(NUM_W - QUO_W - DEN_W) {1'b0}}, denominator} <= num_head);
  wire [DEN_W:0] div_shift = {div_rem_q, quot_q[QUO_W-1]};
  wire div_ge = (div_shift >= {1'b0, denominator});
  // A remainder is below the divisor, so its top bit is zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DEN_W:0] div_diff = div_shift - {1'b0, denominator};
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Sequence
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q        <= PH_IDLE;
      step_q         <= 6'd0;
      zero_q         <= 1'b0;
      count_q        <= {CNT_W{1'b0}};
      magnitude_q    <= {MUL_W{1'b0}};
      digits_q       <= {MUL_W{1'b0}};
      multiplicand_q <= {RAD_W{1'b0}};
      partial_q      <= {RAD_W{1'b0}};
      partial_sub_q  <= 1'b0;
      rad_q          <= {RAD_W{1'b0}};
      rem_q          <= {REM_W{1'b0}};
      root_q         <= {ROOT_W{1'b0}};
      sat_q          <= 1'b0;
      div_rem_q      <= {DEN_W{1'b0}};
      quot_q         <= {QUO_W{1'b0}};
    end else if (width_flush) begin
      phase_q <= PH_IDLE;
    end else begin
      case (phase_q)
        PH_IDLE: begin
          if (width_go) begin
            phase_q        <= PH_PROD;
            step_q         <= 6'd0;
            zero_q         <= go_count_bad | go_square_bad;
            count_q        <= width_count[CNT_W-1:0];
            magnitude_q    <= go_magnitude;
            digits_q       <= {{(MUL_W - CNT_W) {1'b0}}, width_count[CNT_W-1:0]};
            multiplicand_q <= go_square_12;
            partial_q      <= {RAD_W{1'b0}};
            partial_sub_q  <= 1'b0;
            rad_q          <= {RAD_W{1'b0}};
          end
        end

        PH_PROD: begin
          rad_q         <= rad_next;
          partial_q     <= count_phase ? partial[RAD_W-1:0] : ~partial[RAD_W-1:0];
          partial_sub_q <= ~count_phase;
          step_q        <= step_q + 1'b1;
          if (switch_operand) begin
            digits_q       <= magnitude_q;
            multiplicand_q <= magnitude_12;
          end else begin
            digits_q       <= digits_q >> DIG_W;
            multiplicand_q <= multiplicand_q << DIG_W;
          end
          if (step_q == PROD_LAST) begin
            phase_q <= PH_ROOT;
            step_q  <= 6'd0;
            rem_q   <= {REM_W{1'b0}};
            root_q  <= {ROOT_W{1'b0}};
          end
        end

        // 12 V is final in the first step, where a negative or zero value is flagged
        PH_ROOT: begin
          if (step_q == 6'd0 && rad_empty) zero_q <= 1'b1;
          rad_q  <= rad_q << 2;
          rem_q  <= root_ge ? rem_diff[REM_W-1:0] : rem_shift[REM_W-1:0];
          root_q <= {root_q[ROOT_W-2:0], root_ge};
          step_q <= step_q + 1'b1;
          if (step_q == ROOT_LAST) begin
            phase_q <= PH_DIV;
            step_q  <= 6'd0;
          end
        end

        PH_DIV: begin
          step_q <= step_q + 1'b1;
          if (step_q == 6'd0) begin
            sat_q     <= num_sat;
            div_rem_q <= num_sat ? {DEN_W{1'b0}} : num_head[DEN_W-1:0];
            quot_q    <= numerator[QUO_W-1:0];
          end else begin
            div_rem_q <= div_ge ? div_diff[DEN_W-1:0] : div_shift[DEN_W-1:0];
            quot_q    <= {quot_q[QUO_W-2:0], div_ge};
          end
          if (step_q == DIV_LAST) phase_q <= PH_WRITE;
        end

        PH_WRITE: phase_q <= PH_IDLE;

        default: phase_q <= PH_IDLE;
      endcase
    end
  end

  assign width_busy = (phase_q != PH_IDLE);
  assign width_done = (phase_q == PH_WRITE) & ~width_flush;
  assign width_value = zero_q ? {QUO_W{1'b0}} : sat_q ? {QUO_W{1'b1}} : quot_q;

endmodule
