// ============================================================================
// nvu_tb_marker_trace.sv : slips around the RMARKER at the top level
// ============================================================================

module nvu_tb_marker_trace (
    input logic        clk,
    input logic        acq_detect,
    input logic [59:0] rfe_cyc,
    input logic [59:0] rfe_dly_cyc,
    input logic [ 1:0] rfe_dly_slip,
    input logic [ 1:0] rfe_dly_slip_dir,
    input logic [ 5:0] rfe_dly_slip_lane,
    input logic        cfo_slip,
    input logic        cfo_slip_dir,
    input logic [ 2:0] cfo_slip_lane,
    input logic        sfd_acc_start,
    input logic [32:0] sfd_acc_time,
    input logic        sfd_commit,
    input logic        sfd_confirm,
    input logic [39:0] sfd_rmarker
);

  localparam int MAX_SLIPS = 64;

  // Device index from the instance path, because one bind serves both devices
  int device_index = -1;

  initial device_index = nvu_tb_e2e.device_of($sformatf("%m"));

  // ==========================================================================
  // One reception, from acq_detect to the next
  // ==========================================================================
  // Sample times are 33 bits, as the tags of the sample streams give them.
  // A slip takes the sample of its first lane in the stream it travels with.
  int          slip_count;
  longint      slip_cycle   [MAX_SLIPS];
  longint      slip_sample  [MAX_SLIPS];
  bit          slip_skip    [MAX_SLIPS];
  longint      slip_marker  [MAX_SLIPS];
  int          delayed_count;
  longint      delayed_sample [MAX_SLIPS];
  bit          delayed_skip   [MAX_SLIPS];
  bit          commit_seen;
  bit          confirm_seen;
  longint      commit_cycle;
  longint      confirm_cycle;
  longint      commit_marker;
  longint      confirm_marker;
  longint      acc_sample;

  function automatic longint cycle_now();
    return (device_index >= 0) ? nvu_tb_e2e.sys_cycle[device_index] : -1;
  endfunction

  initial begin
    slip_count    = 0;
    delayed_count = 0;
    commit_seen   = 1'b0;
    confirm_seen  = 1'b0;
    acc_sample    = -1;
  end

  always @(negedge clk)
    if (device_index >= 0) begin
      if (acq_detect) begin
        slip_count    = 0;
        delayed_count = 0;
        commit_seen   = 1'b0;
        confirm_seen  = 1'b0;
        acc_sample    = -1;
      end

      // undelayed slip commands, with the marker as it stands on arrival
      if (cfo_slip && slip_count < MAX_SLIPS) begin
        slip_cycle[slip_count]  = cycle_now();
        slip_sample[slip_count] = longint'({rfe_cyc[29:0], cfo_slip_lane});
        slip_skip[slip_count]   = cfo_slip_dir;
        slip_marker[slip_count] = (commit_seen && !confirm_seen) ? longint'(sfd_rmarker[39:7]) : -1;
        slip_count++;
      end

      // the same slips on the delayed stream of chain 0
      if (rfe_dly_slip[0] && delayed_count < MAX_SLIPS) begin
        delayed_sample[delayed_count] = longint'({rfe_dly_cyc[29:0], rfe_dly_slip_lane[2:0]});
        delayed_skip[delayed_count]   = rfe_dly_slip_dir[0];
        delayed_count++;
      end

      if (sfd_acc_start) acc_sample = longint'(sfd_acc_time);
      if (sfd_commit) begin
        commit_seen   = 1'b1;
        commit_cycle  = cycle_now();
        commit_marker = longint'(sfd_rmarker[39:7]);
      end
      if (sfd_confirm && commit_seen && !confirm_seen) begin
        confirm_seen   = 1'b1;
        confirm_cycle  = cycle_now();
        confirm_marker = longint'(sfd_rmarker[39:7]);
      end
    end

endmodule

bind nvu_top nvu_tb_marker_trace u_marker_trace (.*);
