// ============================================================================
// nvu_cir.v : CIR accumulator and despreader, one per chain
// ============================================================================
module nvu_cir (
    clk,
    rst_n,
    seq_abort,
    seq_phase,
    rfe_i,
    rfe_q,
    rfe_valid,
    rfe_cyc,
    cfg_prf,
    cfg_code_len,
    cfg_cir_shift,
    host_code,
    sfd_acc_start,
    sfd_acc_time,
    sfd_acc_freeze,
    sfd_acc_resume,
    sfd_confirm,
    sfd_cancel,
    sfd_restart,
    cfo_slip,
    cfo_slip_dir,
    cfo_slip_lane,
    fp_done,
    host_pub_en,
    host_cir_rd,
    host_cir_addr,
    cir_host_rdata,
    cir_host_ready,
    cir_dsp_valid,
    cir_dsp_tap,
    cir_dsp_i,
    cir_dsp_q,
    cir_dsp_done,
    cir_dsp_buf,
    cir_idle,
    cir_acc_count,
    cir_skip_count,
    cir_sat,
    cir_pub_valid,
    cir_pub,
    cir_slip_defer
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_cir_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Longest code and largest spreading factor L, smaller only for reduced-size layout
  parameter integer LONG_CODE_LEN = NVU_CIR_LC_LONG;
  parameter integer MAX_SPREAD = NVU_CIR_ACCS / NVU_CIR_SLOTS;

  localparam integer LN = NVU_LANES;
  localparam integer BK = NVU_ACC_BANKS;
  localparam integer AW = NVU_ACC_AW;
  localparam integer EW = NVU_CIR_ENT_W;
  localparam integer VW = NVU_CIR_OPV_W;
  localparam integer DW = NVU_CIR_W;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;
  input wire seq_abort;
  // Phase is broadcast to every unit, this one keys on its own commands
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [NVU_PHASE_W-1:0] seq_phase;
  /* verilator lint_on UNUSEDSIGNAL */

  input wire [LN*NVU_SMP_W-1:0] rfe_i;
  input wire [LN*NVU_SMP_W-1:0] rfe_q;
  input wire rfe_valid;
  input wire [NVU_CYC_W-1:0] rfe_cyc;

  input wire cfg_prf;
  input wire cfg_code_len;
  input wire [NVU_CIR_SHIFT_W-1:0] cfg_cir_shift;
  input wire [NVU_CODE_W-1:0] host_code;

  input wire sfd_acc_start;
  input wire [NVU_SMPT_W-1:0] sfd_acc_time;
  input wire sfd_acc_freeze;
  input wire sfd_acc_resume;
  input wire sfd_confirm;
  input wire sfd_cancel;
  input wire sfd_restart;
  input wire cfo_slip;
  input wire cfo_slip_dir;
  input wire [NVU_LANE_W-1:0] cfo_slip_lane;
  input wire fp_done;
  input wire host_pub_en;
  input wire host_cir_rd;
  input wire [NVU_TAP_W-1:0] host_cir_addr;

  output wire [2*DW-1:0] cir_host_rdata;
  output wire cir_host_ready;
  output wire cir_dsp_valid;
  output wire [NVU_TAP_W-1:0] cir_dsp_tap;
  output wire [DW-1:0] cir_dsp_i;
  output wire [DW-1:0] cir_dsp_q;
  output wire cir_dsp_done;
  output wire cir_dsp_buf;
  output wire cir_idle;
  output wire [NVU_ACCCNT_W-1:0] cir_acc_count;
  output wire [NVU_ACCCNT_W-1:0] cir_skip_count;
  output wire cir_sat;
  output wire cir_pub_valid;
  output wire cir_pub;
  output wire cir_slip_defer;

  // ==========================================================================
  // Control
  // ==========================================================================
  wire start_take;
  wire kill;
  wire go;
  wire st_arm;
  wire st_run;
  wire st_dsp;
  wire mode_l4;
  wire mode_long;
  wire s0_start;
  wire s0_cancel;
  wire map_hit;
  wire map_stop;
  wire map_quiet;
  wire route_busy;
  wire pend_v;
  wire [BK-1:0] bank_busy;
  wire [BK-1:0] bank_sat;
  wire dsp_fin;
  wire wr_v;
  wire wr_take;
  wire wr_sat;

  wire drained = ~route_busy & ~(|bank_busy) & ~pend_v;

  // A re-centre drops the accumulation exactly as a cancel does
  wire acc_drop = sfd_cancel | sfd_restart;
  wire sat_evt = (|bank_sat) | (wr_v & wr_take & wr_sat);

  nvu_cir_ctrl #(
      .LONG_CODE_LEN(LONG_CODE_LEN),
      .MAX_SPREAD   (MAX_SPREAD)
  ) u_ctrl (
      .clk          (clk),
      .rst_n        (rst_n),
      .seq_abort    (seq_abort),
      .sfd_acc_start(sfd_acc_start),
      .cfg_prf      (cfg_prf),
      .cfg_code_len (cfg_code_len),
      .s0_start     (s0_start),
      .s0_cancel    (s0_cancel),
      .map_hit      (map_hit),
      .map_stop     (map_stop),
      .map_quiet    (map_quiet),
      .drained      (drained),
      .dsp_fin      (dsp_fin),
      .sat_evt      (sat_evt),
      .start_take   (start_take),
      .kill         (kill),
      .go           (go),
      .st_arm       (st_arm),
      .st_run       (st_run),
      .st_dsp       (st_dsp),
      .mode_l4      (mode_l4),
      .mode_long    (mode_long),
      .cir_idle     (cir_idle),
      .cir_sat      (cir_sat)
  );

  // ==========================================================================
  // Entry map
  // ==========================================================================
  wire [LN-1:0] op_act;
  wire [LN*EW-1:0] op_ent;
  wire [LN*VW-1:0] op_vi;
  wire [LN*VW-1:0] op_vq;
  wire [LN-1:0] op_rep;
  wire clr_v;
  wire [EW-1:0] clr_ent;
  wire park_v;
  wire [EW-1:0] park_ent;
  wire [VW-1:0] park_vi;
  wire [VW-1:0] park_vq;
  wire park_rep;

  nvu_cir_map u_map (
      .clk           (clk),
      .rst_n         (rst_n),
      .seq_abort     (seq_abort),
      .kill          (kill),
      .start_take    (start_take),
      .st_arm        (st_arm),
      .st_run        (st_run),
      .mode_l4       (mode_l4),
      .mode_long     (mode_long),
      .rfe_i         (rfe_i),
      .rfe_q         (rfe_q),
      .rfe_valid     (rfe_valid),
      .rfe_cyc       (rfe_cyc),
      .sfd_acc_time  (sfd_acc_time),
      .sfd_acc_freeze(sfd_acc_freeze),
      .sfd_acc_resume(sfd_acc_resume),
      .sfd_confirm   (sfd_confirm),
      .sfd_cancel    (acc_drop),
      .cfo_slip      (cfo_slip),
      .cfo_slip_dir  (cfo_slip_dir),
      .cfo_slip_lane (cfo_slip_lane),
      .s0_start      (s0_start),
      .s0_cancel     (s0_cancel),
      .map_hit       (map_hit),
      .map_stop      (map_stop),
      .map_quiet     (map_quiet),
      .op_act        (op_act),
      .op_ent        (op_ent),
      .op_vi         (op_vi),
      .op_vq         (op_vq),
      .op_rep        (op_rep),
      .clr_v         (clr_v),
      .clr_ent       (clr_ent),
      .park_v        (park_v),
      .park_ent      (park_ent),
      .park_vi       (park_vi),
      .park_vq       (park_vq),
      .park_rep      (park_rep),
      .acc_count     (cir_acc_count),
      .skip_count    (cir_skip_count),
      .slip_defer    (cir_slip_defer)
  );

  // ==========================================================================
  // Bank routing
  // ==========================================================================
  wire [BK-1:0] bk_act;
  wire [BK*AW-1:0] bk_word;
  wire [BK*VW-1:0] bk_vi;
  wire [BK*VW-1:0] bk_vq;
  wire [BK-1:0] bk_rep;

  nvu_cir_route #(
      .LANES (LN),
      .BANK_W(NVU_LANE_W),
      .ENT_W (EW),
      .VAL_W (VW)
  ) u_route (
      .clk       (clk),
      .rst_n     (rst_n),
      .kill      (kill),
      .op_act    (op_act),
      .op_ent    (op_ent),
      .op_vi     (op_vi),
      .op_vq     (op_vq),
      .op_rep    (op_rep),
      .clr_v     (clr_v),
      .clr_ent   (clr_ent),
      .park_v    (park_v),
      .park_ent  (park_ent),
      .park_vi   (park_vi),
      .park_vq   (park_vq),
      .park_rep  (park_rep),
      .bk_act    (bk_act),
      .bk_word   (bk_word),
      .bk_vi     (bk_vi),
      .bk_vq     (bk_vq),
      .bk_rep    (bk_rep),
      .pend_v    (pend_v),
      .route_busy(route_busy)
  );

  // ==========================================================================
  // Accumulation banks
  // ==========================================================================
  wire dsp_rd;
  wire [BK*AW-1:0] dsp_a_word;
  wire [BK*AW-1:0] dsp_b_word;
  wire [BK*2*DW-1:0] dsp_a_data;
  wire [BK*2*DW-1:0] dsp_b_data;

  genvar gb;
  generate
    for (gb = 0; gb < BK; gb = gb + 1) begin : g_bank
      nvu_cir_bank #(
          .AW   (AW),
          .DEPTH(NVU_ACC_DEPTH),
          .DW   (DW),
          .VW   (VW)
      ) u_bank (
          .clk       (clk),
          .rst_n     (rst_n),
          .op_act    (bk_act[gb]),
          .op_word   (bk_word[gb*AW+:AW]),
          .op_vi     (bk_vi[gb*VW+:VW]),
          .op_vq     (bk_vq[gb*VW+:VW]),
          .op_rep    (bk_rep[gb]),
          .dsp_mode  (st_dsp),
          .dsp_rd    (dsp_rd),
          .dsp_a_word(dsp_a_word[gb*AW+:AW]),
          .dsp_b_word(dsp_b_word[gb*AW+:AW]),
          .dsp_a_data(dsp_a_data[gb*2*DW+:2*DW]),
          .dsp_b_data(dsp_b_data[gb*2*DW+:2*DW]),
          .bank_busy (bank_busy[gb]),
          .bank_sat  (bank_sat[gb])
      );
    end
  endgenerate

  // ==========================================================================
  // Despreader
  // ==========================================================================
  wire [NVU_TAP_W-1:0] wr_tap;
  wire [DW-1:0] wr_i;
  wire [DW-1:0] wr_q;

  nvu_cir_dsp #(
      .LONG_CODE_LEN(LONG_CODE_LEN),
      .MAX_SPREAD   (MAX_SPREAD)
  ) u_dsp (
      .clk          (clk),
      .rst_n        (rst_n),
      .kill         (kill),
      .go           (go),
      .mode_l4      (mode_l4),
      .mode_long    (mode_long),
      .host_code    (host_code),
      .cfg_cir_shift(cfg_cir_shift),
      .dsp_rd       (dsp_rd),
      .dsp_a_word   (dsp_a_word),
      .dsp_b_word   (dsp_b_word),
      .dsp_a_data   (dsp_a_data),
      .dsp_b_data   (dsp_b_data),
      .wr_take      (wr_take),
      .wr_v         (wr_v),
      .wr_tap       (wr_tap),
      .wr_i         (wr_i),
      .wr_q         (wr_q),
      .wr_sat       (wr_sat),
      .dsp_fin      (dsp_fin)
  );

  assign cir_dsp_valid = wr_v & wr_take;
  assign cir_dsp_tap   = wr_tap;
  assign cir_dsp_i     = wr_i;
  assign cir_dsp_q     = wr_q;
  assign cir_dsp_done  = dsp_fin & ~seq_abort;

  // ==========================================================================
  // Result buffers and host port
  // ==========================================================================
  wire [NVU_TAP_W-1:0] sym_len = mode_l4 ?
      (mode_long ? NVU_CIR_N_L4_LONG : NVU_CIR_N_L4_SHORT) :
      (mode_long ? NVU_CIR_N_L2_LONG : NVU_CIR_N_L2_SHORT);

  nvu_cir_res u_res (
      .clk           (clk),
      .rst_n         (rst_n),
      .seq_abort     (seq_abort),
      .go            (go),
      .dsp_fin       (cir_dsp_done),
      .sym_len       (sym_len),
      .fp_done       (fp_done),
      .host_pub_en   (host_pub_en),
      .host_cir_rd   (host_cir_rd),
      .host_cir_addr (host_cir_addr),
      .wr_v          (wr_v),
      .wr_tap        (wr_tap),
      .wr_i          (wr_i),
      .wr_q          (wr_q),
      .wr_take       (wr_take),
      .cir_host_rdata(cir_host_rdata),
      .cir_host_ready(cir_host_ready),
      .cir_dsp_buf   (cir_dsp_buf),
      .cir_pub_valid (cir_pub_valid),
      .cir_pub       (cir_pub)
  );

endmodule
