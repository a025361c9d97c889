// ============================================================================
// nvu_tb_sfd_trace.sv : SFD port activity into the e2e trace
// ============================================================================

module nvu_tb_sfd_trace (
    input logic        clk,
    input logic [ 3:0] seq_phase,
    input logic        seq_abort,
    input logic        acq_detect,
    input logic [39:0] acq_peak_time,
    input logic [95:0] acq_corr_i,
    input logic [95:0] acq_corr_q,
    input logic        acq_corr_valid,
    input logic [29:0] acq_corr_cyc,
    input logic        cfo_coarse_done,
    input logic        cfo_slip,
    input logic        cfo_slip_dir,
    input logic [ 2:0] cfo_slip_lane,
    input logic [27:0] cfo_rate,
    input logic        cfg_prf,
    input logic        cfg_code_len,
    input logic        cfg_sfd_len,
    input logic [ 8:0] cfg_cir_peak,
    input logic [31:0] cfg_sfd,
    input logic [31:0] cfg_det,
    input logic [ 4:0] cfg_acq_m,
    input logic [31:0] host_sfd_tbl,
    input logic        sfd_acc_start,
    input logic [32:0] sfd_acc_time,
    input logic        sfd_acc_freeze,
    input logic        sfd_acc_resume,
    input logic        sfd_commit,
    input logic        sfd_confirm,
    input logic        sfd_cancel,
    input logic [39:0] sfd_rmarker,
    input logic        sfd_rmarker_skip,
    input logic        sfd_proj_valid,
    input logic [23:0] sfd_proj_i,
    input logic [23:0] sfd_proj_q,
    input logic        sfd_proj_tpl,
    input logic        sfd_check_pass,
    input logic        sfd_restart,
    input logic        sfd_abandon
);

  `include "nvu_params.vh"

  localparam int TAIL_CYC = 16;

  // Device index from the instance path, because one bind serves both devices
  int device_index = -1;

  // The correlator stream is traced when the test sets sfd_stream or +sfdstream is given
  bit stream_all = 1'b0;

  // +looptrace keeps the projections and events in the trace for the whole test
  bit loop_all = 1'b0;

  initial begin
    device_index = nvu_tb_e2e.device_of($sformatf("%m"));
    stream_all   = $test$plusargs("sfdstream");
    loop_all     = $test$plusargs("looptrace");
  end

  // Correlator stream from a detection in RX_HUNT until TAIL_CYC cycles after
  // the verdict, an abort or the phase exit
  bit          stream_open = 1'b0;
  int          tail_left   = 0;
  logic        coarse_prev = 1'b0;
  logic [ 3:0] phase_prev  = NVU_PH_IDLE;
  logic [39:0] marker_prev = '0;
  logic        skip_prev   = 1'b0;

  // Marker events
  function automatic string marker_text();
    return $sformatf("%0d %0d", sfd_rmarker, sfd_rmarker_skip);
  endfunction

  function automatic string event_head(string kind);
    return $sformatf("E %0d %0d %0d %s", device_index, nvu_tb_e2e.sys_cycle[device_index],
                     acq_corr_cyc, kind);
  endfunction

  always @(negedge clk)
    if (device_index >= 0 && (loop_all || nvu_tb_e2e.dump_adc[device_index])) begin
      string              line;
      logic signed [11:0] value_i;
      logic signed [11:0] value_q;

      // projections, also read by the coarse-word check
      if (sfd_proj_valid)
        nvu_tb_e2e.trace($sformatf("Q %0d %0d %0d %0d %0d", device_index,
                                   nvu_tb_e2e.sys_cycle[device_index], sfd_proj_tpl,
                                   $signed(sfd_proj_i), $signed(sfd_proj_q)));

      // events
      if (seq_phase != phase_prev)
        nvu_tb_e2e.trace($sformatf("%s %0d", event_head("phase"), seq_phase));
      if (acq_detect)
        nvu_tb_e2e.trace($sformatf("%s %0d %0d %08h %08h %0d %0d %0d %0d", event_head("detect"),
                                   seq_phase, acq_peak_time, cfg_sfd, host_sfd_tbl, cfg_sfd_len,
                                   cfg_prf, cfg_code_len, cfg_cir_peak));
      if (acq_detect) nvu_tb_e2e.trace($sformatf("%s %0d", event_head("detcfg"), cfg_det));
      if (acq_detect)
        nvu_tb_e2e.trace($sformatf("%s %0d %0d", event_head("lead"), $signed(cfo_rate), cfg_acq_m));
      if (sfd_check_pass) nvu_tb_e2e.trace(event_head("pass"));
      if (sfd_restart) nvu_tb_e2e.trace(event_head("restart"));
      if (sfd_abandon) nvu_tb_e2e.trace(event_head("abandon"));
      if (cfo_coarse_done != coarse_prev)
        nvu_tb_e2e.trace($sformatf("%s %0d", event_head("coarse"), cfo_coarse_done));
      if (cfo_slip)
        nvu_tb_e2e.trace($sformatf("%s %0d %0d", event_head("slip"), cfo_slip_dir,
                                   cfo_slip_lane));
      if (sfd_acc_start)
        nvu_tb_e2e.trace($sformatf("%s %0d", event_head("start"), sfd_acc_time));
      if (sfd_acc_freeze) nvu_tb_e2e.trace(event_head("freeze"));
      if (sfd_acc_resume) nvu_tb_e2e.trace(event_head("resume"));
      if (sfd_commit) nvu_tb_e2e.trace($sformatf("%s %s", event_head("commit"), marker_text()));
      if (sfd_confirm) nvu_tb_e2e.trace($sformatf("%s %s", event_head("confirm"), marker_text()));
      if (sfd_cancel) nvu_tb_e2e.trace($sformatf("%s %s", event_head("cancel"), marker_text()));
      if (sfd_rmarker != marker_prev || sfd_rmarker_skip != skip_prev)
        nvu_tb_e2e.trace($sformatf("%s %s", event_head("rmarker"), marker_text()));
      if (seq_abort) nvu_tb_e2e.trace(event_head("abort"));

      // correlator stream
      if (acq_detect && seq_phase == NVU_PH_RX_HUNT
          && (stream_all || nvu_tb_e2e.sfd_stream[device_index])) begin
        stream_open = 1'b1;
        tail_left   = -1;
      end
      if (stream_open) begin
        line = $sformatf("X %0d %0d %0d %0d", device_index, nvu_tb_e2e.sys_cycle[device_index],
                         acq_corr_cyc, acq_corr_valid);
        for (int lane = 0; lane < 8; lane++) begin
          value_i = acq_corr_i[12*lane+:12];
          value_q = acq_corr_q[12*lane+:12];
          line = {line, $sformatf(" %0d %0d", int'(value_i), int'(value_q))};
        end
        nvu_tb_e2e.trace(line);
        if (tail_left < 0 && (sfd_confirm || sfd_cancel || seq_abort
                              || seq_phase < NVU_PH_RX_HUNT || seq_phase > NVU_PH_RX_END))
          tail_left = TAIL_CYC;
        else if (tail_left > 0) tail_left--;
        if (tail_left == 0) stream_open = 1'b0;
      end

      coarse_prev = cfo_coarse_done;
      phase_prev  = seq_phase;
      marker_prev = sfd_rmarker;
      skip_prev   = sfd_rmarker_skip;
    end

endmodule

bind nvu_sfd nvu_tb_sfd_trace u_sfd_trace (.*);
