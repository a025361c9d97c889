// ============================================================================
// nvu_tb_seq_trace.sv : sequencer verdicts into the e2e bench and trace
// ============================================================================

module nvu_tb_seq_trace (
    input logic        clk,
    input logic        acq_detect,
    input logic        sfd_commit,
    input logic        sfd_confirm,
    input logic        sfd_cancel,
    input logic [ 3:0] seq_phase,
    input logic        seq_rx_start,
    input logic        sts_done,
    input logic        seq_frame_end,
    input logic        seq_res_failed,
    input logic [17:0] seq_evt
);

  `include "nvu_params.vh"

  // Device index from the instance path, because one bind serves both devices
  int device_index = -1;

  // +looptrace keeps the verdicts in the trace for the whole test
  bit loop_all = 1'b0;

  initial begin
    device_index = nvu_tb_e2e.device_of($sformatf("%m"));
    loop_all     = $test$plusargs("looptrace");
  end

  // Detection, a cancel that the sequencer takes, every hunting start, the
  // last sts_done and the frame end, each in the device's system cycle, for
  // the bench to judge a lost frame and to aim a timeout
  always @(negedge clk)
    if (device_index >= 0) begin
      longint cycle;
      bit     taken;
      cycle = nvu_tb_e2e.sys_cycle[device_index];
      taken = sfd_cancel && (seq_phase == NVU_PH_RX_TRACK || seq_phase == NVU_PH_RX_SFD);
      if (acq_detect && seq_phase == NVU_PH_RX_HUNT) nvu_tb_e2e.seq_detect_at[device_index] = cycle;
      if (taken) nvu_tb_e2e.seq_cancel_at[device_index] = cycle;
      if (seq_rx_start) nvu_tb_e2e.seq_start_at[device_index].push_back(cycle);
      if (sts_done) nvu_tb_e2e.sts_done_at[device_index] = cycle;
      if (seq_frame_end) begin
        nvu_tb_e2e.seq_end_at[device_index]     = cycle;
        nvu_tb_e2e.seq_end_evt[device_index]    = 32'(seq_evt);
        nvu_tb_e2e.seq_end_phase[device_index]  = 32'(seq_phase);
        nvu_tb_e2e.seq_end_failed[device_index] = seq_res_failed;
      end
      if ((loop_all || nvu_tb_e2e.dump_adc[device_index])
          && (acq_detect || sfd_commit || sfd_confirm || sfd_cancel || seq_frame_end))
        nvu_tb_e2e.trace($sformatf("S %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0h", device_index,
                                   cycle, seq_phase, acq_detect, sfd_commit, sfd_confirm,
                                   sfd_cancel, taken, seq_frame_end, seq_res_failed, seq_evt));
    end

endmodule

bind nvu_seq nvu_tb_seq_trace u_seq_trace (.*);
