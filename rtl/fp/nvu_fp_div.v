// ============================================================================
// nvu_fp_div.v : ten-step restoring divider for the lobe ratio
// ============================================================================
module nvu_fp_div (
    clk,
    rst_n,
    flush,
    start,
    num_abs,
    den,
    done,
    quotient
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_fp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire start;
  input wire [NVU_FP_RATIO_W-1:0] num_abs;
  input signed [NVU_FP_RATIO_W-1:0] den;
  output reg done;
  output reg [NVU_FP_Q_W-1:0] quotient;

  // ==========================================================================
  // Operands
  // ==========================================================================
  // A ratio of one or more, or a lobe that is not convex, gives the full
  // quotient, so the steps below always see num_abs < den.
  wire den_bad;
  wire ratio_full;

  assign den_bad    = den[NVU_FP_RATIO_W-1] || (den == {NVU_FP_RATIO_W{1'b0}});
  assign ratio_full = den_bad || (num_abs >= den);

  localparam integer REM_W = NVU_FP_RATIO_W + 1;
  localparam integer LAST_STEP_I = NVU_FP_Q_BITS - 1;
  localparam [3:0] LAST_STEP = LAST_STEP_I[3:0];

  reg                       busy_q;
  reg  [               3:0] step_q;
  // The remainder stays below the divisor, so its top bit and the first
  // quotient bit are always zero
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [         REM_W-1:0] rem_q;
  reg  [NVU_FP_RATIO_W-1:0] den_q;
  reg  [ NVU_FP_Q_BITS-1:0] bits_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                       full_q;

  // ==========================================================================
  // Steps
  // ==========================================================================
  // The borrow of the one subtraction decides the quotient bit, so no
  // separate compare sits beside the subtractor
  wire [         REM_W-1:0] rem_twice;
  wire [           REM_W:0] rem_diff;
  wire [         REM_W-1:0] rem_less;
  wire                      rem_fits;

  assign rem_twice = {rem_q[REM_W-2:0], 1'b0};
  assign rem_diff  = {1'b0, rem_twice} - {2'b00, den_q};
  assign rem_less  = rem_diff[REM_W-1:0];
  assign rem_fits  = ~rem_diff[REM_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q   <= 1'b0;
      step_q   <= 4'd0;
      rem_q    <= {REM_W{1'b0}};
      den_q    <= {NVU_FP_RATIO_W{1'b0}};
      bits_q   <= {NVU_FP_Q_BITS{1'b0}};
      full_q   <= 1'b0;
      done     <= 1'b0;
      quotient <= {NVU_FP_Q_W{1'b0}};
    end else if (flush) begin
      busy_q <= 1'b0;
      step_q <= 4'd0;
      done   <= 1'b0;
    end else begin
      done <= 1'b0;
      if (start) begin
        busy_q <= 1'b1;
        step_q <= 4'd0;
        rem_q  <= {1'b0, num_abs};
        den_q  <= den;
        bits_q <= {NVU_FP_Q_BITS{1'b0}};
        full_q <= ratio_full;
      end else if (busy_q) begin
        rem_q  <= rem_fits ? rem_less : rem_twice;
        bits_q <= {bits_q[NVU_FP_Q_BITS-2:0], rem_fits};
        step_q <= step_q + 4'd1;
        if (step_q == LAST_STEP) begin
          busy_q   <= 1'b0;
          done     <= 1'b1;
          quotient <= full_q ? (1 << NVU_FP_Q_BITS) : {1'b0, bits_q[NVU_FP_Q_BITS-2:0], rem_fits};
        end
      end
    end
  end

endmodule
