// ============================================================================
// nvu_tb_cfo_trace.sv : NCO loads and slips into the e2e trace
// ============================================================================

module nvu_tb_cfo_trace (
    input logic        clk,
    input logic        cfo_nco_load,
    input logic [23:0] cfo_nco_word,
    input logic        cfo_slip,
    input logic        cfo_slip_dir,
    input logic [ 2:0] cfo_slip_lane
);

  // Device index from the instance path, because one bind serves both devices
  int device_index = -1;

  initial device_index = nvu_tb_e2e.device_of($sformatf("%m"));

  // Commands in the cycles of the ADC dump, sampled with it
  always @(negedge clk)
    if (device_index >= 0 && (cfo_nco_load || cfo_slip))
      if (nvu_tb_e2e.dump_adc[device_index])
        nvu_tb_e2e.trace($sformatf("F %0d %0d %0d %0d %0d %0d %0d", device_index,
                                   nvu_tb_e2e.sys_cycle[device_index], cfo_nco_load,
                                   $signed(cfo_nco_word), cfo_slip, cfo_slip_dir, cfo_slip_lane));

endmodule

bind nvu_cfo nvu_tb_cfo_trace u_cfo_trace (.*);
