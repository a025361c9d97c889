// ============================================================================
// nvu_tb_cfo_trace.sv : NCO loads, slips and drift inputs into the e2e trace
// ============================================================================

module nvu_tb_cfo_trace (
    input logic        clk,
    input logic        cfo_nco_load,
    input logic [23:0] cfo_nco_word,
    input logic        cfo_slip,
    input logic        cfo_slip_dir,
    input logic [ 2:0] cfo_slip_lane,
    input logic        dem_phase_valid,
    input logic [15:0] dem_phase_err,
    input logic        acq_detect,
    input logic        cfo_coarse_done,
    input logic        sfd_proj_valid,
    input logic        sfd_proj_tpl,
    input logic        sts_part_valid,
    input logic        sfd_commit,
    input logic [39:0] sfd_rmarker,
    input logic [29:0] rfe_dly_cyc,
    input logic [15:0] cfo_res_live,
    input logic [15:0] cfo_res_mean,
    input logic [15:0] cfo_res_sts,
    input logic        cfo_drift_valid,
    input logic [18:0] cfo_drift_rx,
    input logic [18:0] cfo_drift_sts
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

  // Drift terms and the inputs of their residual fallback, once per frame
  int          tpl_count   = 0;
  int          part_count  = 0;
  bit          marker_open = 1'b0;
  bit          marker_seen = 1'b0;
  logic [15:0] res_marker  = '0;
  logic [39:0] rmarker     = '0;
  logic        drift_prev  = 1'b0;

  always @(negedge clk)
    if (device_index >= 0) begin
      if (acq_detect) begin
        tpl_count   = 0;
        part_count  = 0;
        marker_open = 1'b0;
        marker_seen = 1'b0;
      end else begin
        if (cfo_coarse_done && sfd_proj_valid && sfd_proj_tpl) tpl_count++;
        if (sts_part_valid) part_count++;

        // r_m is the live residual of the delayed cycle that carries the RMARKER
        if (marker_open && rfe_dly_cyc == sfd_rmarker[39:10]) begin
          res_marker  = cfo_res_live;
          rmarker     = sfd_rmarker;
          marker_open = 1'b0;
          marker_seen = 1'b1;
        end
        if (sfd_commit) marker_open = !marker_seen;
      end

      if (cfo_drift_valid && !drift_prev)
        nvu_tb_e2e.trace($sformatf("FR %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
                                   device_index, nvu_tb_e2e.sys_cycle[device_index], rmarker,
                                   marker_seen, $signed(res_marker), $signed(cfo_res_mean),
                                   $signed(cfo_res_sts), $signed(cfo_drift_rx),
                                   $signed(cfo_drift_sts), tpl_count, part_count));
      drift_prev = cfo_drift_valid;
    end

endmodule

bind nvu_cfo nvu_tb_cfo_trace u_cfo_trace (.*);
