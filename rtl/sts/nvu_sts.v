// ============================================================================
// nvu_sts.v : STS keystream and STS CIR unit
// ============================================================================
module nvu_sts (
    clk,
    rst_n,
    seq_phase,
    seq_abort,
    seq_tx_start,
    seq_rx_start,
    cfg_prf,
    cfg_sts_segs,
    cfg_sts_offset,
    cfg_sts_frame,
    cfg_chain,
    host_sts_key,
    host_sts_iv,
    tx_sts_take,
    sts_tx_bits,
    sts_tx_valid,
    rfe_dly_i,
    rfe_dly_q,
    rfe_dly_valid,
    rfe_dly_cyc,
    rfe_dly_slip,
    rfe_dly_slip_dir,
    rfe_dly_slip_lane,
    sfd_confirm,
    sfd_rmarker,
    sfd_rmarker_skip,
    fp_sts_rd,
    fp_sts_addr,
    sts_cir_valid,
    sts_cir_tap,
    sts_cir_i,
    sts_cir_q,
    sts_done,
    sts_sat,
    sts_part_valid,
    sts_part_i,
    sts_part_q,
    sts_underrun,
    sts_busy
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_sts_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // STS CIR taps per chain, fewer only for reduced-size layout
  parameter integer STS_TAPS = NVU_STS_TAPS;

  localparam integer ChainSmpW = NVU_LANES * NVU_SMP_W;
  localparam integer LastTapInt = STS_TAPS - 1;
  localparam [7:0] LastTap = LastTapInt[7:0];

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;

  // Sequencer and active set
  input wire [NVU_PHASE_W-1:0] seq_phase;
  input wire seq_abort;
  input wire seq_tx_start;
  input wire seq_rx_start;
  input wire cfg_prf;
  input wire [NVU_STSSEG_W-1:0] cfg_sts_segs;
  input wire [7:0] cfg_sts_offset;
  input wire [31:0] cfg_sts_frame;
  /* verilator lint_off UNUSEDSIGNAL */
  // Both chains are accumulated, so the acquisition chain plays no part here
  input wire cfg_chain;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [NVU_STS_BLOCK_W-1:0] host_sts_key;
  input wire [NVU_STS_BLOCK_W-1:0] host_sts_iv;

  // Transmitter
  input wire [1:0] tx_sts_take;
  output wire [1:0] sts_tx_bits;
  output wire sts_tx_valid;

  // Delayed receive stream, both chains
  input wire [NVU_CHAINS*ChainSmpW-1:0] rfe_dly_i;
  input wire [NVU_CHAINS*ChainSmpW-1:0] rfe_dly_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // Chain 1 repeats the valid, tag and slips of chain 0, the checker compares them
  input wire [NVU_CHAINS-1:0] rfe_dly_valid;
  input wire [NVU_CHAINS*NVU_CYC_W-1:0] rfe_dly_cyc;
  input wire [NVU_CHAINS-1:0] rfe_dly_slip;
  input wire [NVU_CHAINS-1:0] rfe_dly_slip_dir;
  input wire [NVU_CHAINS*NVU_LANE_W-1:0] rfe_dly_slip_lane;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire sfd_confirm;
  input wire [NVU_TIME_W-1:0] sfd_rmarker;
  input wire sfd_rmarker_skip;

  // First-path read port
  input wire fp_sts_rd;
  input wire [NVU_STS_TAP_W-1:0] fp_sts_addr;

  // STS CIR stream, partial sums and status
  output wire sts_cir_valid;
  output reg [NVU_STS_TAP_W-1:0] sts_cir_tap;
  output wire [NVU_CHAINS*NVU_STS_ACC_W-1:0] sts_cir_i;
  output wire [NVU_CHAINS*NVU_STS_ACC_W-1:0] sts_cir_q;
  output wire sts_done;
  output wire sts_sat;
  output reg sts_part_valid;
  output wire [NVU_CHAINS*NVU_STS_ACC_W-1:0] sts_part_i;
  output wire [NVU_CHAINS*NVU_STS_ACC_W-1:0] sts_part_q;
  output wire sts_underrun;
  output wire sts_busy;

  // ==========================================================================
  // Operation set-up
  // ==========================================================================
  wire restart = seq_tx_start | seq_rx_start;
  wire phase_off = (seq_phase == NVU_PH_IDLE) | (seq_phase == NVU_PH_ABORT) |
                   (seq_phase == NVU_PH_REARM);

  reg p4_q;
  reg [NVU_STSSEG_W-1:0] segs_q;
  reg [7:0] offset_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p4_q     <= 1'b0;
      segs_q   <= NVU_STS_NONE;
      offset_q <= 8'd0;
    end else if (restart) begin
      p4_q     <= cfg_prf;
      segs_q   <= cfg_sts_segs;
      offset_q <= cfg_sts_offset;
    end
  end

  // Coarse peak tap, -OFFSET clamped to the window
  wire [NVU_STS_TAP_W-1:0] peak_tap;
  wire [7:0] offset_neg = -offset_q;

  assign peak_tap = ~offset_q[7] ? {NVU_STS_TAP_W{1'b0}} :
                    (offset_neg > LastTap) ? LastTap[NVU_STS_TAP_W-1:0] : offset_neg[NVU_STS_TAP_W-1:0];

  // ==========================================================================
  // Keystream
  // ==========================================================================
  wire [2:0] ks_bits;
  wire [NVU_STS_KS_CNT_W:0] ks_count;
  wire [1:0] rx_take;
  wire trk_busy;
  wire ks_busy;
  wire [1:0] ks_take = trk_busy ? rx_take : tx_sts_take;

  nvu_sts_ks u_ks (
      .clk        (clk),
      .rst_n      (rst_n),
      .ks_stop    (seq_abort | (phase_off & ~restart)),
      .ks_restart (restart),
      .ks_enable  (cfg_sts_segs != NVU_STS_NONE),
      .ks_key     (host_sts_key),
      .ks_iv      (host_sts_iv),
      .ks_frame   (cfg_sts_frame),
      .ks_take    (ks_take),
      .ks_bits    (ks_bits),
      .ks_count   (ks_count),
      .ks_underrun(sts_underrun),
      .ks_busy    (ks_busy)
  );

  assign sts_tx_bits  = ks_bits[1:0];
  assign sts_tx_valid = (ks_count >= 9'd2);

  // ==========================================================================
  // Positions and pulse window
  // ==========================================================================
  wire rt_enter;
  wire rt_repeat;
  wire rt_skip;
  wire [NVU_LANE_W-1:0] rt_lane;
  wire mid_en;
  wire acc_clear;
  wire acc_en;
  wire [2:0] acc_phase;
  wire [2*NVU_STS_WIN-1:0] acc_win;
  wire part_report;
  wire part_clear;
  wire out_valid;
  wire [NVU_STS_TAP_W-1:0] out_tap;
  wire out_done;
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [NVU_STS_POS_W-1:0] trk_first_pos;
  /* verilator lint_on UNUSEDSIGNAL */

  nvu_sts_track #(
      .STS_TAPS(STS_TAPS)
  ) u_track (
      .clk             (clk),
      .rst_n           (rst_n),
      .trk_stop        (seq_abort | phase_off),
      .trk_p4          (p4_q),
      .trk_segs        (segs_q),
      .trk_offset      (offset_q),
      .sfd_confirm     (sfd_confirm),
      .sfd_rmarker     (sfd_rmarker),
      .sfd_rmarker_skip(sfd_rmarker_skip),
      .in_valid        (rfe_dly_valid[0]),
      .in_cyc          (rfe_dly_cyc[NVU_CYC_W-1:0]),
      .in_slip         (rfe_dly_slip[0]),
      .in_slip_dir     (rfe_dly_slip_dir[0]),
      .in_slip_lane    (rfe_dly_slip_lane[NVU_LANE_W-1:0]),
      .ks_bits         (ks_bits),
      .ks_take         (rx_take),
      .rt_enter        (rt_enter),
      .rt_repeat       (rt_repeat),
      .rt_skip         (rt_skip),
      .rt_lane         (rt_lane),
      .mid_en          (mid_en),
      .acc_clear       (acc_clear),
      .acc_en          (acc_en),
      .acc_phase       (acc_phase),
      .acc_win         (acc_win),
      .part_report     (part_report),
      .part_clear      (part_clear),
      .out_valid       (out_valid),
      .out_tap         (out_tap),
      .out_done        (out_done),
      .trk_busy        (trk_busy),
      .trk_first_pos   (trk_first_pos)
  );

  // ==========================================================================
  // STS CIR per chain
  // ==========================================================================
  wire [NVU_CHAINS-1:0] chain_sat;

  // The stream has the read port to itself, fp reads only after sts_done
  wire rd_en = out_valid | fp_sts_rd;
  wire [NVU_STS_TAP_W-1:0] rd_tap = out_valid ? out_tap : fp_sts_addr;

  genvar chain;
  generate
    for (chain = 0; chain < NVU_CHAINS; chain = chain + 1) begin : g_chain
      nvu_sts_cir #(
          .STS_TAPS(STS_TAPS)
      ) u_cir (
          .clk        (clk),
          .rst_n      (rst_n),
          .rt_enter   (rt_enter),
          .rt_repeat  (rt_repeat),
          .rt_skip    (rt_skip),
          .rt_lane    (rt_lane),
          .in_i       (rfe_dly_i[chain*ChainSmpW+:ChainSmpW]),
          .in_q       (rfe_dly_q[chain*ChainSmpW+:ChainSmpW]),
          .mid_en     (mid_en),
          .acc_clear  (acc_clear),
          .acc_en     (acc_en),
          .acc_p4     (p4_q),
          .acc_phase  (acc_phase),
          .acc_win    (acc_win),
          .part_report(part_report),
          .part_clear (part_clear),
          .peak_tap   (peak_tap),
          .rd_en      (rd_en),
          .rd_tap     (rd_tap),
          .cir_i      (sts_cir_i[chain*NVU_STS_ACC_W+:NVU_STS_ACC_W]),
          .cir_q      (sts_cir_q[chain*NVU_STS_ACC_W+:NVU_STS_ACC_W]),
          .part_i     (sts_part_i[chain*NVU_STS_ACC_W+:NVU_STS_ACC_W]),
          .part_q     (sts_part_q[chain*NVU_STS_ACC_W+:NVU_STS_ACC_W]),
          .cir_sat    (chain_sat[chain])
      );
    end
  endgenerate

  // ==========================================================================
  // Outputs
  // ==========================================================================
  // Read data lags the tap address by one cycle
  reg cir_valid_q;
  reg done_q;
  reg [1:0] part_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cir_valid_q    <= 1'b0;
      sts_cir_tap    <= {NVU_STS_TAP_W{1'b0}};
      done_q         <= 1'b0;
      sts_part_valid <= 1'b0;
      part_valid_q   <= 2'b00;
    end else begin
      cir_valid_q    <= out_valid & ~seq_abort & ~phase_off;
      sts_cir_tap    <= out_tap;
      done_q         <= out_done & ~seq_abort & ~phase_off;
      part_valid_q   <= {part_valid_q[0], acc_en & part_report};
      sts_part_valid <= part_valid_q[1];
    end
  end

  // Gated again by the phase of their own cycle, because a failure taken in the
  // cycle before already shows IDLE or REARM here
  assign sts_cir_valid = cir_valid_q & ~phase_off;
  assign sts_done      = done_q & ~phase_off;

  assign sts_sat       = |chain_sat;
  assign sts_busy      = ks_busy | trk_busy;

endmodule
