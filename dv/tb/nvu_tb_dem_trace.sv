// ============================================================================
// nvu_tb_dem_trace.sv : data receiver stages into the e2e trace
// ============================================================================

// The lines are written only with +demtrace and while the bench dumps the
// trace monitors of the device, so other tests keep their traces unchanged.

// ----------------------------------------------------------------------------
// Unit ports: start, template, delayed stream and results
// ----------------------------------------------------------------------------
module nvu_tb_dem_trace (
    input logic         clk,
    input logic         seq_abort,
    input logic         seq_rx_start,
    input logic         cfg_prf,
    input logic         cfg_chain,
    input logic         cfg_payload,
    input logic [  1:0] cfg_sts_segs,
    input logic [159:0] rfe_dly_i,
    input logic [159:0] rfe_dly_q,
    input logic [  1:0] rfe_dly_valid,
    input logic [ 59:0] rfe_dly_cyc,
    input logic [  1:0] rfe_dly_slip,
    input logic [  1:0] rfe_dly_slip_dir,
    input logic [  5:0] rfe_dly_slip_lane,
    input logic         sfd_commit,
    input logic         sfd_confirm,
    input logic         sfd_cancel,
    input logic [ 39:0] sfd_rmarker,
    input logic [  4:0] dem_tpl_addr,
    input logic [ 47:0] sfd_tpl_data,
    input logic         dem_phr_valid,
    input logic         dem_phr_err,
    input logic         dem_done,
    input logic         dem_pay_err,
    input logic [  9:0] dem_rx_len,
    input logic         dem_rx_rate,
    input logic [ 10:0] dem_rs_fixed,
    input logic         dem_buf_we,
    input logic [  7:0] dem_buf_addr,
    input logic [ 31:0] dem_buf_wdata,
    input logic [ 15:0] cfo_res_live,
    input logic [ 15:0] cfo_res_tpl,
    input logic         cfo_res_valid,
    input logic         active,
    input logic [  2:0] state_q,
    input logic [  1:0] wr_slips,
    input logic [ 29:0] rd_cyc_q,
    input logic         str_valid,
    input logic [ 15:0] str_res,
    input logic [  1:0] str_slips,
    input logic         renew_start,
    input logic         renew_commit,
    input logic         set_valid,
    input logic [  1:0] set_slips,
    input logic [ 95:0] set_wi,
    input logic [ 95:0] set_wq
);

  localparam int SmpW = 10;
  localparam int StsSegment = 33280;
  localparam int StsGap = 512;

  localparam int Sets = 3;
  localparam int Fingers = 4;

  int     device_index = -1;
  bit     enabled = 1'b0;
  bit     tracing = 1'b0;
  bit     first_word = 1'b0;
  bit     first_mean = 1'b0;
  bit     first_read = 1'b0;
  bit     commit_seen = 1'b0;
  logic [17:0] word_last;
  logic [16:0] mean_last;
  logic [29:0] read_last;
  int     scan_age = 0;
  logic [4:0] last_addr;
  longint phr_start;
  logic [14:0] results_q = 15'd0;
  logic signed [SmpW-1:0] sample_i;
  logic signed [SmpW-1:0] sample_q;
  logic signed [23:0] tap_i;
  logic signed [23:0] tap_q;

  initial begin
    device_index = nvu_tb_e2e.device_of($sformatf("%m"));
    enabled = $test$plusargs("demtrace");
  end

  function automatic longint sts_samples(logic [1:0] segments);
    int count;
    count = (segments == 2'd3) ? 4 : int'(segments);
    return (count == 0) ? 0 : longint'(count) * StsSegment + StsGap;
  endfunction

  always @(negedge clk) begin
    if (enabled && device_index >= 0 && nvu_tb_e2e.dump_adc[device_index]) begin
      longint cycle;
      cycle = nvu_tb_e2e.sys_cycle[device_index];

      // Start and frame timing
      if (sfd_commit || sfd_confirm || sfd_cancel)
        nvu_tb_e2e.trace($sformatf("DS %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", device_index,
                                   cycle, sfd_commit, sfd_confirm, sfd_cancel, sfd_rmarker,
                                   cfg_chain, cfg_prf, cfg_payload, cfg_sts_segs));
      if (sfd_commit && cfg_payload) begin
        tracing    = 1'b1;
        first_word = 1'b1;
        first_mean = 1'b1;
        first_read = 1'b1;
        scan_age  = 0;
        phr_start = longint'(sfd_rmarker[39:7]) + sts_samples(cfg_sts_segs);
      end

      // Template taps, one cycle after their address
      tap_i = sfd_tpl_data[23:0];
      tap_q = sfd_tpl_data[47:24];
      if (tracing && scan_age >= 1 && scan_age <= 40)
        nvu_tb_e2e.trace($sformatf("DT %0d %0d %0d %0d %0d", device_index, cycle, last_addr,
                                   int'(tap_i), int'(tap_q)));
      last_addr = dem_tpl_addr;
      if (tracing) scan_age++;

      // Delayed stream of the demodulated chain from a little before the PHR,
      // and every slip of the frame
      if (tracing) begin
        int     c;
        longint tag;
        c   = int'(cfg_chain);
        tag = longint'(rfe_dly_cyc[30*c+:30]);
        if (rfe_dly_slip[c])
          nvu_tb_e2e.trace($sformatf("DL %0d %0d %0d %0d %0d %0d", device_index, cycle, tag,
                                     rfe_dly_valid[c], rfe_dly_slip_dir[c],
                                     rfe_dly_slip_lane[3*c+:3]));
        if (rfe_dly_valid[c] && 8 * tag + 8 >= phr_start - 64) begin
          string line;
          line = $sformatf("DX %0d %0d", device_index, tag);
          for (int lane = 0; lane < 8; lane++) begin
            sample_i = rfe_dly_i[(8*c+lane)*SmpW+:SmpW];
            sample_q = rfe_dly_q[(8*c+lane)*SmpW+:SmpW];
            line = {line, $sformatf(" %0d %0d", int'(sample_i), int'(sample_q))};
          end
          nvu_tb_e2e.trace(line);
        end
      end

      // Residual and slip count of the buffer words, whenever either changes
      if (tracing && active && (first_word || {cfo_res_live, wr_slips} != word_last)) begin
        int c;
        c = int'(cfg_chain);
        nvu_tb_e2e.trace($sformatf("DD %0d %0d %0d %0d %0d", device_index, cycle,
                                   rfe_dly_cyc[30*c+:30], int'($signed(cfo_res_live)), wr_slips));
        word_last  = {cfo_res_live, wr_slips};
        first_word = 1'b0;
      end

      // Template mean and its valid level, whenever either changes
      if (tracing && (first_mean || {cfo_res_valid, cfo_res_tpl} != mean_last)) begin
        nvu_tb_e2e.trace($sformatf("DM %0d %0d %0d %0d", device_index, cycle, cfo_res_valid,
                                   int'($signed(cfo_res_tpl))));
        first_mean = 1'b0;
      end
      mean_last = {cfo_res_valid, cfo_res_tpl};

      // Read position at the PHR start and after every jump of the replay
      if (tracing && (state_q >= 3'd2) && (state_q <= 3'd4)) begin
        if (first_read || rd_cyc_q != read_last + 30'd1)
          nvu_tb_e2e.trace($sformatf("DP %0d %0d %0d", device_index, cycle, rd_cyc_q));
        first_read = 1'b0;
        read_last  = rd_cyc_q;
      end

      // Weight renewals: the word they start on, and the sets they bring
      if (tracing && renew_start)
        nvu_tb_e2e.trace($sformatf("DK %0d %0d %0d %0d %0d %0d %0d", device_index, cycle,
                                   rd_cyc_q, str_valid, int'($signed(str_res)),
                                   int'($signed(cfo_res_tpl)), str_slips));
      if (tracing && commit_seen && set_valid) begin
        string line;
        line = $sformatf("DN %0d %0d %0d", device_index, cycle, set_slips);
        for (int slot = 0; slot < Sets * Fingers; slot++)
          line = {line, $sformatf(" %0d %0d", int'($signed(set_wi[8*slot+:8])),
                                  int'($signed(set_wq[8*slot+:8])))};
        nvu_tb_e2e.trace(line);
      end
      commit_seen = renew_commit;

      // Results, whenever one of the level outputs or the RS count changes
      if ({dem_phr_valid, dem_phr_err, dem_done, dem_pay_err, dem_rs_fixed} != results_q)
        nvu_tb_e2e.trace($sformatf("DE %0d %0d %0d %0d %0d %0d %0d %0d %0d", device_index,
                                   cycle, dem_phr_valid, dem_phr_err, dem_done, dem_pay_err,
                                   dem_rx_len, dem_rx_rate, dem_rs_fixed));
      results_q = {dem_phr_valid, dem_phr_err, dem_done, dem_pay_err, dem_rs_fixed};
      if (dem_buf_we)
        nvu_tb_e2e.trace($sformatf("DB %0d %0d %0d %08h", device_index, cycle, dem_buf_addr,
                                   dem_buf_wdata));

      if (dem_phr_err || dem_done || sfd_cancel || seq_abort || seq_rx_start) tracing = 1'b0;
    end
  end

endmodule

// ----------------------------------------------------------------------------
// Viterbi decoder ports
// ----------------------------------------------------------------------------
module nvu_tb_vit_trace (
    input logic       clk,
    input logic       dem_clear,
    input logic       vit_in_valid,
    input logic       vit_in_first,
    input logic       vit_in_last,
    input logic [3:0] vit_in_pos,
    input logic [3:0] vit_in_pol,
    input logic       vit_out_valid,
    input logic       vit_out_bit,
    input logic       vit_out_last
);

  int device_index = -1;
  bit enabled = 1'b0;
  logic signed [3:0] soft_pos;
  logic signed [3:0] soft_pol;

  initial begin
    device_index = nvu_tb_e2e.device_of($sformatf("%m"));
    enabled = $test$plusargs("demtrace");
  end

  assign soft_pos = vit_in_pos;
  assign soft_pol = vit_in_pol;

  always @(negedge clk)
    if (enabled && device_index >= 0 && nvu_tb_e2e.dump_adc[device_index]) begin
      if (dem_clear)
        nvu_tb_e2e.trace($sformatf("DC %0d %0d", device_index,
                                   nvu_tb_e2e.sys_cycle[device_index]));
      if (vit_in_valid)
        nvu_tb_e2e.trace($sformatf("DV %0d %0d %0d %0d %0d %0d", device_index,
                                   nvu_tb_e2e.sys_cycle[device_index], vit_in_first,
                                   vit_in_last, int'(soft_pos), int'(soft_pol)));
      if (vit_out_valid)
        nvu_tb_e2e.trace($sformatf("DW %0d %0d %0d %0d", device_index,
                                   nvu_tb_e2e.sys_cycle[device_index], vit_out_bit,
                                   vit_out_last));
    end

endmodule

// ----------------------------------------------------------------------------
// RS decoder ports
// ----------------------------------------------------------------------------
module nvu_tb_rs_trace (
    input logic       clk,
    input logic       rs_in_valid,
    input logic       rs_in_first,
    input logic [5:0] rs_in_k,
    input logic [5:0] rs_in_sym,
    input logic       rs_out_valid,
    input logic [5:0] rs_out_sym,
    input logic       rs_out_last,
    input logic       rs_out_fail,
    input logic [2:0] rs_out_nerr
);

  int device_index = -1;
  bit enabled = 1'b0;

  initial begin
    device_index = nvu_tb_e2e.device_of($sformatf("%m"));
    enabled = $test$plusargs("demtrace");
  end

  always @(negedge clk)
    if (enabled && device_index >= 0 && nvu_tb_e2e.dump_adc[device_index]) begin
      if (rs_in_valid)
        nvu_tb_e2e.trace($sformatf("DR %0d %0d %0d %0d %0d", device_index,
                                   nvu_tb_e2e.sys_cycle[device_index], rs_in_first, rs_in_k,
                                   rs_in_sym));
      if (rs_out_valid)
        nvu_tb_e2e.trace($sformatf("DQ %0d %0d %0d %0d %0d %0d", device_index,
                                   nvu_tb_e2e.sys_cycle[device_index], rs_out_sym, rs_out_last,
                                   rs_out_fail, rs_out_nerr));
    end

endmodule

bind nvu_dem nvu_tb_dem_trace u_dem_trace (.*);
bind nvu_dem_vit nvu_tb_vit_trace u_vit_trace (.*);
bind nvu_dem_rs nvu_tb_rs_trace u_rs_trace (.*);
