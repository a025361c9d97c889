// ============================================================================
// nvu_top_cov.sv : test plan cover points at the top level
// ============================================================================
module nvu_top_cov (
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] paddr,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic        pready,
    input logic        pslverr,
    input logic        afe_rx_en,
    input logic        afe_tx_en,
    input logic        host_cmd_tx,
    input logic        host_cmd_rx,
    input logic        host_cmd_delayed,
    input logic        host_cmd_abort,
    input logic        cfg_prf,
    input logic        cfg_code_len,
    input logic        cfg_sfd_len,
    input logic [ 1:0] cfg_sts_segs,
    input logic        cfg_rate,
    input logic        cfg_payload,
    input logic [12:0] cfg_psr,
    input logic [39:0] cfg_dx_time,
    input logic [39:0] seq_time,
    input logic [ 3:0] seq_phase,
    input logic        seq_tx_start,
    input logic [ 2:0] seq_tx_lane,
    input logic        seq_cfg_load,
    input logic [17:0] seq_evt
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Decodes
  // ==========================================================================
  logic        apb_done;
  logic        apb_error;
  logic        full_write;
  logic        commit_done;
  logic        rearm_copy;
  logic [39:0] tx_first;
  logic [29:0] tx_lead;
  logic [29:0] rx_lead;

  function automatic logic [39:0] shr_span(input logic prf, input logic code_len,
                                           input logic sfd_len, input logic [12:0] psr);
    logic [39:0] symbol;
    logic [39:0] count;
    symbol = (code_len ? 40'd127 : 40'd31) * (prf ? 40'd2 : 40'd4);
    count  = {27'd0, psr} + (sfd_len ? 40'd16 : 40'd8);
    return 40'd128 * count * symbol;
  endfunction

  function automatic logic read_only(input logic [15:0] address);
    return address == NVU_REG_ID || address == NVU_REG_VERSION || address == NVU_REG_STATUS ||
        address == NVU_REG_SYS_TIME_LO || address == NVU_REG_SYS_TIME_HI ||
        (address >= NVU_REG_RES_FRAME && address <= NVU_REG_DROP_CNT);
  endfunction

  assign apb_done = psel && penable && pready;
  assign apb_error = apb_done && pslverr;
  assign full_write = pwrite && pstrb == 4'hF && paddr[1:0] == 2'b00;
  assign commit_done = apb_done && !pslverr && pwrite && paddr == NVU_REG_CTRL &&
      pwdata[NVU_CTRL_COMMIT];
  assign rearm_copy = seq_cfg_load && seq_evt[NVU_EVT_REARM];

  // The commands come in W+1, one cycle after the CTRL write completes
  assign tx_first = cfg_dx_time - shr_span(cfg_prf, cfg_code_len, cfg_sfd_len, cfg_psr);
  assign tx_lead = tx_first[39:10] - seq_time[39:10] + 30'd1;
  assign rx_lead = cfg_dx_time[39:10] - seq_time[39:10] + 30'd1;

  // ==========================================================================
  // Transmitted modes
  // ==========================================================================
  c_tx_p62_c31_s8 :
  cover property (@(posedge clk) disable iff (!rst_n)
      seq_tx_start && {cfg_prf, cfg_code_len, cfg_sfd_len} == 3'd0);

  c_tx_p62_c31_s16 :
  cover property (@(posedge clk) disable iff (!rst_n)
      seq_tx_start && {cfg_prf, cfg_code_len, cfg_sfd_len} == 3'd1);

  c_tx_p62_c127_s8 :
  cover property (@(posedge clk) disable iff (!rst_n)
      seq_tx_start && {cfg_prf, cfg_code_len, cfg_sfd_len} == 3'd2);

  c_tx_p62_c127_s16 :
  cover property (@(posedge clk) disable iff (!rst_n)
      seq_tx_start && {cfg_prf, cfg_code_len, cfg_sfd_len} == 3'd3);

  c_tx_p124_c31_s8 :
  cover property (@(posedge clk) disable iff (!rst_n)
      seq_tx_start && {cfg_prf, cfg_code_len, cfg_sfd_len} == 3'd4);

  c_tx_p124_c31_s16 :
  cover property (@(posedge clk) disable iff (!rst_n)
      seq_tx_start && {cfg_prf, cfg_code_len, cfg_sfd_len} == 3'd5);

  c_tx_p124_c127_s8 :
  cover property (@(posedge clk) disable iff (!rst_n)
      seq_tx_start && {cfg_prf, cfg_code_len, cfg_sfd_len} == 3'd6);

  c_tx_p124_c127_s16 :
  cover property (@(posedge clk) disable iff (!rst_n)
      seq_tx_start && {cfg_prf, cfg_code_len, cfg_sfd_len} == 3'd7);

  c_tx_psr_32 :
  cover property (@(posedge clk) disable iff (!rst_n) seq_tx_start && cfg_psr == 13'd32);

  c_tx_psr_4096 :
  cover property (@(posedge clk) disable iff (!rst_n) seq_tx_start && cfg_psr == 13'd4096);

  c_tx_sts_1 :
  cover property (@(posedge clk) disable iff (!rst_n) seq_tx_start && cfg_sts_segs == NVU_STS_ONE);

  c_tx_sts_2 :
  cover property (@(posedge clk) disable iff (!rst_n) seq_tx_start && cfg_sts_segs == NVU_STS_TWO);

  c_tx_sts_4 :
  cover property (@(posedge clk) disable iff (!rst_n) seq_tx_start && cfg_sts_segs == NVU_STS_FOUR);

  c_tx_rate_6m8 :
  cover property (@(posedge clk) disable iff (!rst_n) seq_tx_start && cfg_payload && !cfg_rate);

  c_tx_rate_27m2 :
  cover property (@(posedge clk) disable iff (!rst_n) seq_tx_start && cfg_payload && cfg_rate);

  c_tx_lane_1 :
  cover property (@(posedge clk) disable iff (!rst_n) seq_tx_start && seq_tx_lane == 3'd1);

  c_tx_lane_2 :
  cover property (@(posedge clk) disable iff (!rst_n) seq_tx_start && seq_tx_lane == 3'd2);

  c_tx_lane_3 :
  cover property (@(posedge clk) disable iff (!rst_n) seq_tx_start && seq_tx_lane == 3'd3);

  c_tx_lane_4 :
  cover property (@(posedge clk) disable iff (!rst_n) seq_tx_start && seq_tx_lane == 3'd4);

  c_tx_lane_5 :
  cover property (@(posedge clk) disable iff (!rst_n) seq_tx_start && seq_tx_lane == 3'd5);

  c_tx_lane_6 :
  cover property (@(posedge clk) disable iff (!rst_n) seq_tx_start && seq_tx_lane == 3'd6);

  c_tx_lane_7 :
  cover property (@(posedge clk) disable iff (!rst_n) seq_tx_start && seq_tx_lane == 3'd7);

  // ==========================================================================
  // Late boundary, one sample either side
  // ==========================================================================
  c_late_tx_first_taken :
  cover property (@(posedge clk) disable iff (!rst_n)
      host_cmd_tx && host_cmd_delayed && tx_lead == 30'd16 && tx_first[9:7] == 3'd0);

  c_late_tx_last_late :
  cover property (@(posedge clk) disable iff (!rst_n)
      host_cmd_tx && host_cmd_delayed && tx_lead == 30'd15 && tx_first[9:7] == 3'd7);

  c_late_rx_first_taken :
  cover property (@(posedge clk) disable iff (!rst_n)
      host_cmd_rx && host_cmd_delayed && rx_lead == 30'd4 && cfg_dx_time[9:7] == 3'd0);

  c_late_rx_last_late :
  cover property (@(posedge clk) disable iff (!rst_n)
      host_cmd_rx && host_cmd_delayed && rx_lead == 30'd3 && cfg_dx_time[9:7] == 3'd7);

  // ==========================================================================
  // Abort per phase
  // ==========================================================================
  c_abort_tx_wait :
  cover property (@(posedge clk) disable iff (!rst_n)
      host_cmd_abort && seq_phase == NVU_PH_TX_WAIT);

  c_abort_tx_shr :
  cover property (@(posedge clk) disable iff (!rst_n) host_cmd_abort && seq_phase == NVU_PH_TX_SHR);

  c_abort_tx_sts :
  cover property (@(posedge clk) disable iff (!rst_n) host_cmd_abort && seq_phase == NVU_PH_TX_STS);

  c_abort_tx_data :
  cover property (@(posedge clk) disable iff (!rst_n)
      host_cmd_abort && seq_phase == NVU_PH_TX_DATA);

  c_abort_rx_wait :
  cover property (@(posedge clk) disable iff (!rst_n)
      host_cmd_abort && seq_phase == NVU_PH_RX_WAIT);

  c_abort_rx_hunt :
  cover property (@(posedge clk) disable iff (!rst_n)
      host_cmd_abort && seq_phase == NVU_PH_RX_HUNT);

  // ==========================================================================
  // COMMIT around the re-arm copy
  // ==========================================================================
  c_commit_copy_m3 :
  cover property (@(posedge clk) disable iff (!rst_n) commit_done ##3 rearm_copy);

  c_commit_copy_m2 :
  cover property (@(posedge clk) disable iff (!rst_n) commit_done ##2 rearm_copy);

  c_commit_copy_m1 :
  cover property (@(posedge clk) disable iff (!rst_n) commit_done ##1 rearm_copy);

  c_commit_copy_0 :
  cover property (@(posedge clk) disable iff (!rst_n) commit_done && rearm_copy);

  c_commit_copy_p1 :
  cover property (@(posedge clk) disable iff (!rst_n) rearm_copy ##1 commit_done);

  c_commit_copy_p2 :
  cover property (@(posedge clk) disable iff (!rst_n) rearm_copy ##2 commit_done);

  // ==========================================================================
  // Reset in mid-operation
  // ==========================================================================
  // The reset is asynchronous, so each point looks at the previous edge.
  c_reset_in_tx :
  cover property (@(posedge clk) !rst_n && $past(rst_n && afe_tx_en));

  c_reset_in_rx :
  cover property (@(posedge clk) !rst_n && $past(rst_n && afe_rx_en));

  c_reset_in_wait :
  cover property (@(posedge clk) !rst_n && $past(rst_n && psel && penable && !pready));

  // ==========================================================================
  // PSLVERR rules
  // ==========================================================================
  // Every mapped register reads without error, so an aligned read that fails
  // is an unmapped address.
  c_err_unmapped :
  cover property (@(posedge clk) disable iff (!rst_n) apb_error && !pwrite && paddr[1:0] == 2'b00);

  c_err_misaligned :
  cover property (@(posedge clk) disable iff (!rst_n) apb_error && paddr[1:0] != 2'b00);

  c_err_strobe :
  cover property (@(posedge clk) disable iff (!rst_n)
      apb_error && pwrite && pstrb != 4'hF && paddr[1:0] == 2'b00);

  c_err_read_only :
  cover property (@(posedge clk) disable iff (!rst_n) apb_error && full_write && read_only(paddr));

  c_err_rx_buffer :
  cover property (@(posedge clk) disable iff (!rst_n)
      apb_error && full_write && paddr >= 16'h1400 && paddr <= 16'h17FC);

  c_err_cir_window :
  cover property (@(posedge clk) disable iff (!rst_n)
      apb_error && full_write && paddr >= 16'h2000 && paddr <= 16'h3FFC);

  c_err_psr_range :
  cover property (@(posedge clk) disable iff (!rst_n)
      apb_error && full_write && paddr == NVU_REG_PSR);

  c_err_acq_m_range :
  cover property (@(posedge clk) disable iff (!rst_n)
      apb_error && full_write && paddr == NVU_REG_ACQ_CFG);

  c_err_both_starts :
  cover property (@(posedge clk) disable iff (!rst_n)
      apb_error && full_write && paddr == NVU_REG_CTRL && pwdata[NVU_CTRL_TX_START] &&
      pwdata[NVU_CTRL_RX_START]);

endmodule

bind nvu_top nvu_top_cov u_nvu_top_cov (.*);
