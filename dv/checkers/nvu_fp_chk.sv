// ============================================================================
// nvu_fp_chk.sv : first-path assertions, bound to nvu_fp
// ============================================================================
module nvu_fp_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        seq_abort,
    input logic [ 1:0] cir_dsp_valid,
    input logic [17:0] cir_dsp_tap,
    input logic [47:0] cir_dsp_i,
    input logic [47:0] cir_dsp_q,
    input logic [ 1:0] cir_dsp_done,
    input logic [ 1:0] cir_dsp_buf,
    input logic        cfg_chain,
    input logic        sts_done,
    input logic [47:0] sts_cir_i,
    input logic [47:0] sts_cir_q,
    input logic [ 8:0] cfg_cir_peak,
    input logic [ 7:0] cfg_sts_offset,
    input logic [ 7:0] cfg_sts_pnr,
    input logic        sts_frame,
    input logic        job_sts_q,
    input logic        sts_level_q,
    input logic        fp_sts_rd,
    input logic [ 5:0] fp_sts_addr,
    input logic        pre_rotate,
    input logic        sts_rotate,
    input logic        fp_done,
    input logic [18:0] fp_index,
    input logic [23:0] fp_amp,
    input logic [23:0] fp_peak,
    input logic [18:0] fp_sts_index,
    input logic        fp_sts_trust,
    input logic [ 1:0] chain_fin
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_fp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Peak seen on each chain
  // ==========================================================================
  function automatic logic [23:0] modulus(input logic [23:0] re, input logic [23:0] im);
    logic [23:0] a;
    logic [23:0] b;
    a = re[23] ? 24'(-re) : re;
    b = im[23] ? 24'(-im) : im;
    return (a > b) ? a + (b >> 1) : b + (a >> 1);
  endfunction

  // Taps pass the same number of stages as in the unit, and an abort drops
  // every tap still in them, as the specification states.
  logic [23:0] peak_mag[2];
  logic [ 8:0] peak_tap[2];
  logic [ 1:0] pipe_valid[NVU_FP_MAG_LAT];
  logic [23:0] pipe_mag[NVU_FP_MAG_LAT][2];
  logic [ 8:0] pipe_tap[NVU_FP_MAG_LAT][2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_mag   <= '{default: '0};
      peak_tap   <= '{default: '0};
      pipe_valid <= '{default: '0};
      pipe_mag   <= '{default: '{default: '0}};
      pipe_tap   <= '{default: '{default: '0}};
    end else begin
      for (int c = 0; c < 2; c++) begin
        pipe_valid[0][c] <= cir_dsp_valid[c] && !seq_abort;
        pipe_mag[0][c]   <= modulus(cir_dsp_i[c*24+:24], cir_dsp_q[c*24+:24]);
        pipe_tap[0][c]   <= cir_dsp_tap[c*9+:9];
        for (int k = 1; k < NVU_FP_MAG_LAT; k++) begin
          pipe_valid[k][c] <= pipe_valid[k-1][c] && !seq_abort;
          pipe_mag[k][c]   <= pipe_mag[k-1][c];
          pipe_tap[k][c]   <= pipe_tap[k-1][c];
        end
        if (pipe_valid[NVU_FP_MAG_LAT-1][c]
            && (pipe_tap[NVU_FP_MAG_LAT-1][c] == 9'd0 || pipe_mag[NVU_FP_MAG_LAT-1][c] > peak_mag[c]))
        begin
          peak_mag[c] <= pipe_mag[NVU_FP_MAG_LAT-1][c];
          peak_tap[c] <= pipe_tap[NVU_FP_MAG_LAT-1][c];
        end
      end
    end
  end

  // ==========================================================================
  // Combined peak slot of the two windows
  // ==========================================================================
  // Each chain keeps its own copy of the window magnitudes, cleared by tap 0,
  // and the slot of the largest sum is taken afresh whenever a result is due.
  logic signed [11:0] win_first;
  logic        [23:0] win_mag[2][32];
  logic signed [11:0] comb_peak_pos;

  assign win_first = $signed({3'b000, cfg_cir_peak}) - 12'sd24;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_mag <= '{default: '{default: '0}};
    end else begin
      for (int c = 0; c < 2; c++) begin
        if (pipe_valid[NVU_FP_MAG_LAT-1][c]) begin
          logic signed [11:0] offset;
          offset = $signed({3'b000, pipe_tap[NVU_FP_MAG_LAT-1][c]}) - win_first;
          if (pipe_tap[NVU_FP_MAG_LAT-1][c] == 9'd0) begin
            win_mag[c] <= '{default: '0};
          end
          if (offset >= 0 && offset < 32) win_mag[c][offset[4:0]] <= pipe_mag[NVU_FP_MAG_LAT-1][c];
        end
      end
    end
  end

  always_comb begin
    logic [24:0] best;
    best = 25'(win_mag[0][0]) + 25'(win_mag[1][0]);
    comb_peak_pos = win_first;
    for (int s = 1; s < 32; s++) begin
      if (25'(win_mag[0][s]) + 25'(win_mag[1][s]) > best) begin
        best = 25'(win_mag[0][s]) + 25'(win_mag[1][s]);
        comb_peak_pos = win_first + 12'(s);
      end
    end
  end

  // ==========================================================================
  // Combined peak seen in the STS reads
  // ==========================================================================
  logic        sts_read_q;
  logic [ 5:0] sts_addr_q;
  logic [24:0] sts_peak_mag;
  logic [ 5:0] sts_peak_tap;
  logic [24:0] sts_mag[64];
  logic signed [11:0] sts_peak_pos;

  assign sts_peak_pos = $signed({3'b000, cfg_cir_peak}) + $signed({{4{cfg_sts_offset[7]}}, cfg_sts_offset})
      + $signed({6'd0, sts_peak_tap});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sts_read_q   <= 1'b0;
      sts_addr_q   <= '0;
      sts_peak_mag <= '0;
      sts_peak_tap <= '0;
      sts_mag      <= '{default: '0};
    end else begin
      sts_read_q <= fp_sts_rd && !seq_abort;
      sts_addr_q <= fp_sts_addr;
      if (sts_read_q) begin
        logic [24:0] m;
        m = 25'(modulus(sts_cir_i[23:0], sts_cir_q[23:0]))
            + 25'(modulus(sts_cir_i[47:24], sts_cir_q[47:24]));
        sts_mag[sts_addr_q] <= m;
        if (sts_addr_q == 6'd0 || m > sts_peak_mag) begin
          sts_peak_mag <= m;
          sts_peak_tap <= sts_addr_q;
        end
      end
    end
  end

  // Trust level of the read taps, without the edge condition
  function automatic logic trust_level(input logic [24:0] mags[64], input logic [5:0] peak_at,
                                       input logic [24:0] peak_level, input logic [7:0] pnr_field);
    logic [24:0] side[7];
    logic [24:0] swap;
    logic [39:0] noise;
    logic [39:0] side_sum;
    logic [39:0] peak;
    logic [39:0] pnr;
    int          k;

    noise = '0;
    for (int t = 0; t < 8; t++) noise += 40'(mags[t]);
    noise = noise >> 3;

    side = '{default: '0};
    k = 0;
    for (int t = 0; t < 64; t++) begin
      if (t % 8 == int'(peak_at) % 8 && t != int'(peak_at)) begin
        side[k] = mags[t];
        k++;
      end
    end
    for (int a = 0; a < 7; a++) begin
      for (int b = a + 1; b < 7; b++) begin
        if (side[b] < side[a]) begin
          swap    = side[a];
          side[a] = side[b];
          side[b] = swap;
        end
      end
    end
    side_sum = '0;
    for (int a = 0; a < 5; a++) side_sum += 40'(side[a]);

    peak = 40'(peak_level);
    pnr  = 40'(pnr_field);
    return peak >= 5 * noise && 40 * peak + 5 * pnr * noise >= pnr * side_sum;
  endfunction

  logic sts_level_ok;

  assign sts_level_ok = trust_level(sts_mag, sts_peak_tap, sts_peak_mag, cfg_sts_pnr);

  // ==========================================================================
  // Expected fp_done
  // ==========================================================================
  // The preamble result is due NVU_FP_LATENCY cycles after the later
  // despread, the STS result NVU_FP_STS_LATENCY cycles after sts_done. A
  // frame with STS reports once both are due.
  logic [                   1:0] seen;
  logic [                   1:0] seen_next;
  logic                          pair_now;
  logic [    NVU_FP_LATENCY-1:0] pre_pipe;
  logic [NVU_FP_STS_LATENCY-1:0] sts_pipe;
  logic                          pre_due;
  logic                          sts_due;
  logic                          pre_fire;
  logic                          sts_fire;
  logic                          expect_done;
  logic [                   1:0] wait_pub;
  logic [                   1:0] held_buf;

  assign seen_next = seen | (cir_dsp_done & {2{!seq_abort}});
  assign pair_now  = (&seen_next) && !seq_abort;
  assign pre_fire  = pre_pipe[NVU_FP_LATENCY-1];
  assign sts_fire  = sts_pipe[NVU_FP_STS_LATENCY-1];
  assign expect_done = job_sts_q ? ((pre_fire || pre_due) && (sts_fire || sts_due)) : pre_fire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen     <= '0;
      pre_pipe <= '0;
      sts_pipe <= '0;
      pre_due  <= 1'b0;
      sts_due  <= 1'b0;
      wait_pub <= '0;
      held_buf <= '0;
    end else begin
      seen     <= (pair_now || seq_abort) ? 2'b00 : seen_next;
      pre_pipe <= seq_abort ? '0 : {pre_pipe[NVU_FP_LATENCY-2:0], pair_now};
      sts_pipe <= seq_abort ? '0 : {sts_pipe[NVU_FP_STS_LATENCY-2:0], sts_done && sts_frame};
      if (seq_abort || expect_done || pair_now) begin
        pre_due <= 1'b0;
        sts_due <= 1'b0;
      end else begin
        pre_due <= pre_due || pre_fire;
        sts_due <= sts_due || sts_fire;
      end
      for (int c = 0; c < 2; c++) begin
        if (seq_abort || fp_done || (job_sts_q && pre_fire)) begin
          wait_pub[c] <= 1'b0;
        end else if (cir_dsp_done[c]) begin
          wait_pub[c] <= 1'b1;
          held_buf[c] <= cir_dsp_buf[c];
        end
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  a_fp_before_peak :
  assert property (@(posedge clk) disable iff (!rst_n)
      fp_done |-> $signed({3'b000, fp_index[18:10]}) <= comb_peak_pos || fp_index == 19'd0);

  a_sts_fp_before_peak :
  assert property (@(posedge clk) disable iff (!rst_n)
      fp_done && job_sts_q |-> $signed({3'b000, fp_sts_index[18:10]}) <= sts_peak_pos
                               || fp_sts_index == 19'd0);

  a_fp_peak_value :
  assert property (@(posedge clk) disable iff (!rst_n)
      fp_done |-> fp_peak == peak_mag[cfg_chain] && fp_amp <= fp_peak);

  // The preamble and STS jobs share one refinement, so the STS job starts
  // only once the preamble result is due and no pair finishes during it.
  logic sts_job;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sts_job <= 1'b0;
    end else if (seq_abort || fp_done) begin
      sts_job <= 1'b0;
    end else if (sts_done && sts_frame) begin
      sts_job <= 1'b1;
    end
  end

  a_fp_sts_after_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      sts_done && sts_frame && !seq_abort |-> pre_due || pre_fire);

  a_no_pair_in_sts_job :
  assert property (@(posedge clk) disable iff (!rst_n) sts_job |-> cir_dsp_done == 2'b00);

  a_fp_done_once_fixed :
  assert property (@(posedge clk) disable iff (!rst_n) fp_done == expect_done);

  a_no_tap_before_pub :
  assert property (@(posedge clk) disable iff (!rst_n) (wait_pub & cir_dsp_valid) == 2'b00);

  a_no_tap_in_rotation :
  assert property (@(posedge clk) disable iff (!rst_n) pre_rotate |-> cir_dsp_valid == 2'b00);

  a_sts_rotation_after_reads :
  assert property (@(posedge clk) disable iff (!rst_n) sts_rotate |-> !fp_sts_rd);

  a_buf_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((cir_dsp_buf ^ held_buf) & wait_pub) == 2'b00);

  a_sts_reads_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      fp_sts_rd && fp_sts_addr != 6'd0 |-> $past(fp_sts_rd) && fp_sts_addr == $past(fp_sts_addr) + 6'd1);

  a_sts_reads_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      fp_sts_rd && !$past(fp_sts_rd) |-> fp_sts_addr == 6'd0 && $past(sts_done && sts_frame));

  a_no_sts_results :
  assert property (@(posedge clk) disable iff (!rst_n)
      fp_done && !job_sts_q |-> !fp_sts_trust && fp_sts_index == 19'd0);

  a_sts_trust_level :
  assert property (@(posedge clk) disable iff (!rst_n)
      fp_done && job_sts_q |-> sts_level_q == sts_level_ok && (sts_level_ok || !fp_sts_trust));

  a_abort_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_abort |=> chain_fin == 2'b00 && !fp_done && !fp_sts_rd);

endmodule

bind nvu_fp nvu_fp_chk u_nvu_fp_chk (.*);
