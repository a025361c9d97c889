// ============================================================================
// nvu_tb_cir_trace.sv : CIR accumulation commands into the e2e trace
// ============================================================================

module nvu_tb_cir_trace (
    input logic        clk,
    input logic        rfe_valid,
    input logic [29:0] rfe_cyc,
    input logic        sfd_acc_start,
    input logic [32:0] sfd_acc_time,
    input logic        sfd_acc_freeze,
    input logic        sfd_acc_resume,
    input logic        sfd_confirm,
    input logic        sfd_cancel,
    input logic        cfo_slip,
    input logic        cfo_slip_dir,
    input logic [ 2:0] cfo_slip_lane
);

  // Device index from the instance path, because one bind serves both devices
  int device_index = -1;

  initial device_index = nvu_tb_e2e.device_of($sformatf("%m"));

  // Commands with the cycle tag of the samples they are aligned with. Both
  // chains write the same lines.
  always @(negedge clk)
    if (device_index >= 0 && (sfd_acc_start || sfd_acc_freeze || sfd_acc_resume || sfd_confirm
                              || sfd_cancel || cfo_slip))
      if (nvu_tb_e2e.dump_adc[device_index])
        nvu_tb_e2e.trace($sformatf("K %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
                                   device_index, rfe_cyc, rfe_valid, sfd_acc_start, sfd_acc_time,
                                   sfd_acc_freeze, sfd_acc_resume, sfd_confirm, sfd_cancel,
                                   cfo_slip, cfo_slip_dir, cfo_slip_lane));

endmodule

bind nvu_cir nvu_tb_cir_trace u_cir_trace (.*);
