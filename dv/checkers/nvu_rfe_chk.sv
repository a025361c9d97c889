// ============================================================================
// nvu_rfe_chk.sv : front end and NCO pairing assertions
// ============================================================================

// ----------------------------------------------------------------------------
// Per-chain checks, bound to every nvu_rfe
// ----------------------------------------------------------------------------
module nvu_rfe_chk (
    input wire         clk,
    input wire         rst_n,
    input wire         seq_rx_start,
    input wire [3:0]   seq_phase,
    input wire [4:0]   cfg_agc_init,
    input wire [4:0]   rfe_gain,
    input wire         rfe_gain_step,
    input wire [2:0]   rfe_gain_delta,
    input wire [79:0]  rfe_i,
    input wire [79:0]  rfe_q,
    input wire         rfe_valid,
    input wire [29:0]  rfe_cyc,
    input wire         cfo_slip,
    input wire         cfo_slip_dir,
    input wire [2:0]   cfo_slip_lane,
    input wire [79:0]  rfe_dly_i,
    input wire [79:0]  rfe_dly_q,
    input wire         rfe_dly_valid,
    input wire [29:0]  rfe_dly_cyc,
    input wire         rfe_dly_slip,
    input wire         rfe_dly_slip_dir,
    input wire [2:0]   rfe_dly_slip_lane
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_rfe_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LOAD_LAT = 4;
  localparam integer HISTORY = NVU_RFE_STEP_DLY + 1;

  // Histories, entry j holds the value of j cycles ago
  reg [4:0] gain_past[1:HISTORY];
  reg [3:0] phase_past[1:LOAD_LAT];
  reg start_past[1:LOAD_LAT];
  reg [4:0] init_past;
  integer settled;
  integer j;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled <= 0;
    end else begin
      if (settled <= HISTORY) begin
        settled <= settled + 1;
      end
      gain_past[1] <= rfe_gain;
      for (j = 2; j <= HISTORY; j = j + 1) begin
        gain_past[j] <= gain_past[j-1];
      end
      phase_past[1] <= seq_phase;
      start_past[1] <= seq_rx_start;
      for (j = 2; j <= LOAD_LAT; j = j + 1) begin
        phase_past[j] <= phase_past[j-1];
        start_past[j] <= start_past[j-1];
      end
      init_past <= cfg_agc_init;
    end
  end

  wire history_ok = (settled > HISTORY);
  wire gain_moved = (rfe_gain != gain_past[1]);
  wire start_load = start_past[LOAD_LAT] && (rfe_gain == init_past);
  wire hunt_step = (phase_past[LOAD_LAT] == NVU_PH_RX_HUNT) &&
                   ((rfe_gain == gain_past[1] + 5'd1) || (rfe_gain == gain_past[1] - 5'd1));
  wire [4:0] step_move = gain_past[NVU_RFE_STEP_DLY] - gain_past[NVU_RFE_STEP_DLY+1];

  // Gain moves by one step while hunting, or loads the initial word
  property p_gain_move;
    @(posedge clk) disable iff (!rst_n || !history_ok) gain_moved |-> (start_load || hunt_step);
  endproperty
  a_gain_move :
  assert property (p_gain_move)
  else $error("rfe: gain moved outside RX_HUNT or by more than one step");

  // Step flag and delta agree
  property p_delta_code;
    @(posedge clk) disable iff (!rst_n)
      rfe_gain_step ? (rfe_gain_delta == 3'b001 || rfe_gain_delta == 3'b111) :
                      (rfe_gain_delta == 3'b000);
  endproperty
  a_delta_code :
  assert property (p_delta_code)
  else $error("rfe: gain delta without a step or out of range");

  // The flag follows the gain change by the AFE and pipeline latency
  property p_step_align;
    @(posedge clk) disable iff (!rst_n || !history_ok)
      rfe_gain_step |-> (step_move == {{2{rfe_gain_delta[2]}}, rfe_gain_delta});
  endproperty
  a_step_align :
  assert property (p_step_align)
  else $error("rfe: gain step flag not aligned with the gain change");

  // ==========================================================================
  // Delayed stream
  // ==========================================================================
  localparam integer DLY = NVU_RFE_DLY_CYC;

  integer dly_settled;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) dly_settled <= 0;
    else if (dly_settled <= DLY) dly_settled <= dly_settled + 1;
  end

  wire dly_history_ok = (dly_settled > DLY);

  // Valid and slips are exact copies of the undelayed ones
  property p_dly_valid;
    @(posedge clk) disable iff (!rst_n || !dly_history_ok)
      (rfe_dly_valid == $past(rfe_valid, DLY)) && (rfe_dly_slip == $past(cfo_slip, DLY));
  endproperty
  a_dly_valid :
  assert property (p_dly_valid)
  else $error("rfe: delayed valid or slip differs from the stream %0d cycles earlier", DLY);

  // Samples and tag while valid, slip fields with every slip
  property p_dly_data;
    @(posedge clk) disable iff (!rst_n || !dly_history_ok)
      rfe_dly_valid |-> (rfe_dly_i == $past(rfe_i, DLY)) && (rfe_dly_q == $past(rfe_q, DLY)) &&
                        (rfe_dly_cyc == $past(rfe_cyc, DLY));
  endproperty
  a_dly_data :
  assert property (p_dly_data)
  else $error("rfe: delayed samples or tag differ from the stream %0d cycles earlier", DLY);

  property p_dly_slip;
    @(posedge clk) disable iff (!rst_n || !dly_history_ok)
      rfe_dly_slip |-> (rfe_dly_slip_dir == $past(cfo_slip_dir, DLY)) &&
                       (rfe_dly_slip_lane == $past(cfo_slip_lane, DLY));
  endproperty
  a_dly_slip :
  assert property (p_dly_slip)
  else $error("rfe: delayed slip fields differ");

  // Nothing valid comes out before the buffer has filled
  property p_dly_fill;
    @(posedge clk) disable iff (!rst_n) !dly_history_ok |-> !rfe_dly_valid && !rfe_dly_slip;
  endproperty
  a_dly_fill :
  assert property (p_dly_fill)
  else $error("rfe: delayed stream valid before the buffer filled");

endmodule

// ----------------------------------------------------------------------------
// Both chains, instantiated by the top-level bench
// ----------------------------------------------------------------------------
module nvu_rfe_pair_chk (
    input wire        clk,
    input wire        rst_n,
    input wire [23:0] phase_0,
    input wire [23:0] phase_1
);

  // Flops behind the reset synchronizer keep their power-up state until the first clock edge
  // when the synchronized reset starts low, so the check begins after that edge.
  logic powered_q = 1'b0;
  always @(posedge clk) powered_q <= 1'b1;

  property p_equal_phase;
    @(posedge clk) disable iff (!rst_n || !powered_q) phase_0 == phase_1;
  endproperty
  a_equal_phase :
  assert property (p_equal_phase)
  else $error("rfe: NCO phases of the two chains differ");

endmodule

bind nvu_rfe nvu_rfe_chk u_rfe_chk (.*);

bind nvu_top nvu_rfe_pair_chk u_rfe_pair_chk (
    .clk    (clk),
    .rst_n  (rst_sync_n),
    .phase_0(rfe_nco_phase[23:0]),
    .phase_1(rfe_nco_phase[47:24])
);
