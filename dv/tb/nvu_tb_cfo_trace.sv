// ============================================================================
// nvu_tb_cfo_trace.sv : NCO loads and slips into the e2e trace
// ============================================================================

module nvu_tb_cfo_trace (
    input logic        clk,
    input logic        cfo_nco_load,
    input logic [23:0] cfo_nco_word,
    input logic        cfo_slip,
    input logic        cfo_slip_dir,
    input logic [ 2:0] cfo_slip_lane,
    input logic        dem_phase_valid,
    input logic [15:0] dem_phase_err
);

  // Device index from the instance path, because one bind serves both devices
  int device_index = -1;

  // +looptrace keeps the loop's inputs and loads in the trace for the whole test
  bit loop_all = 1'b0;

  initial begin
    device_index = nvu_tb_e2e.device_of($sformatf("%m"));
    loop_all     = $test$plusargs("looptrace");
  end

  // Commands in the cycles of the ADC dump, sampled with it, or all with +looptrace
  always @(negedge clk)
    if (device_index >= 0 && (cfo_nco_load || cfo_slip))
      if (loop_all || nvu_tb_e2e.dump_adc[device_index])
        nvu_tb_e2e.trace($sformatf("F %0d %0d %0d %0d %0d %0d %0d", device_index,
                                   nvu_tb_e2e.sys_cycle[device_index], cfo_nco_load,
                                   $signed(cfo_nco_word), cfo_slip, cfo_slip_dir, cfo_slip_lane));

  // Data phase errors
  always @(negedge clk)
    if (device_index >= 0 && loop_all && dem_phase_valid)
      nvu_tb_e2e.trace($sformatf("FD %0d %0d %0d", device_index,
                                 nvu_tb_e2e.sys_cycle[device_index], $signed(dem_phase_err)));

endmodule

bind nvu_cfo nvu_tb_cfo_trace u_cfo_trace (.*);
