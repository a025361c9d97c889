// ============================================================================
// nvu_tb_sfd_trace.sv : SFD projections into the e2e trace
// ============================================================================

module nvu_tb_sfd_trace (
    input logic        clk,
    input logic        sfd_proj_valid,
    input logic [23:0] sfd_proj_i,
    input logic [23:0] sfd_proj_q,
    input logic        sfd_proj_tpl
);

  // Device index from the instance path, because one bind serves both devices
  int device_index = -1;

  initial device_index = nvu_tb_e2e.device_of($sformatf("%m"));

  always @(negedge clk)
    if (device_index >= 0 && sfd_proj_valid)
      if (nvu_tb_e2e.dump_adc[device_index])
        nvu_tb_e2e.trace($sformatf("Q %0d %0d %0d %0d %0d", device_index,
                                   nvu_tb_e2e.sys_cycle[device_index], sfd_proj_tpl,
                                   $signed(sfd_proj_i), $signed(sfd_proj_q)));

endmodule

bind nvu_sfd nvu_tb_sfd_trace u_sfd_trace (.*);
