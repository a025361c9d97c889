// ============================================================================
// nvu_sfd_chk.sv : SFD unit assertions
// ============================================================================
module nvu_sfd_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        seq_abort,
    input wire        seek_go,
    input wire [32:0] seek_peak,
    input wire [ 8:0] sym_len,
    input wire        sfd_active,
    input wire        win_track,
    input wire        win_step,
    input wire [32:0] next_start,
    input wire        slip_evt,
    input wire        slip_dir,
    input wire [ 2:0] cfo_slip_lane,
    input wire [29:0] acq_corr_cyc,
    input wire        chunk_valid,
    input wire [ 1:0] chunk_idx,
    input wire [95:0] chunk_i,
    input wire [95:0] chunk_q,
    input wire        sfd_proj_valid,
    input wire [23:0] sfd_proj_i,
    input wire [23:0] sfd_proj_q,
    input wire        sfd_proj_tpl,
    input wire        cmd_freeze,
    input wire        cmd_resume,
    input wire [15:0] cmd_sym,
    input wire [ 2:0] cmd_level,
    input wire        cir_entered,
    input wire [15:0] cir_sym,
    input wire        sfd_acc_start,
    input wire        sfd_acc_freeze,
    input wire        sfd_acc_resume,
    input wire        sfd_commit,
    input wire        sfd_confirm,
    input wire        sfd_cancel,
    input wire [39:0] sfd_rmarker,
    input wire        sfd_rmarker_skip,
    input wire        sfd_acc_wt,
    input wire [15:0] sfd_acc_neg,
    input wire [15:0] sfd_acc_zero,
    input wire [12:0] sfd_acc_count,
    input wire [15:0] snap_hist,
    input wire [12:0] snap_cnt,
    input wire        sfd_long,
    input wire [31:0] sfd_tbl,
    input wire        hist_clear,
    input wire        hist_shift,
    input wire        dec_valid,
    input wire        dec_tpl,
    input wire [42:0] dec_y,
    input wire        dec_soft,
    input wire        soft_busy,
    input wire [40:0] last_energy,
    input wire [ 7:0] soft_field,
    input wire [ 7:0] tern_field,
    input wire        sfd_check_pend,
    input wire        sfd_check_pass,
    input wire        sfd_restart,
    input wire        sfd_abandon,
    input wire [ 6:0] det_syms,
    input wire [ 7:0] det_factor,
    input wire        det_scan,
    input wire [ 2:0] det_step,
    input wire [71:0] det_tpl_i,
    input wire [71:0] det_tpl_q,
    input wire        det_verdict,
    input wire        det_found,
    input wire [ 4:0] det_tap,
    input wire [ 6:0] det_count,
    input wire [40:0] det_energy,
    input wire [34:0] det_window_power
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_acq_defs.vh"
  `include "nvu_sfd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Frame bookkeeping
  // ==========================================================================
  reg started;
  reg committed;
  reg verdict;
  reg frozen;
  reg first_win;
  reg recentred;
  reg checked;
  reg quiet;
  integer recentres;
  integer tpl_projs;
  reg [32:0] expect_start;
  integer slips_seen;
  longint deviation;
  wire signed [32:0] start_diff = next_start - expect_start;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started      <= 1'b0;
      committed    <= 1'b0;
      verdict      <= 1'b0;
      frozen       <= 1'b0;
      first_win    <= 1'b1;
      recentred    <= 1'b0;
      checked      <= 1'b0;
      quiet        <= 1'b0;
      recentres    <= 0;
      tpl_projs    <= 0;
      expect_start <= 33'd0;
      slips_seen   <= 0;
    end else if (seek_go || seq_abort) begin
      started    <= 1'b0;
      committed  <= 1'b0;
      verdict    <= 1'b0;
      frozen     <= 1'b0;
      first_win  <= 1'b1;
      recentred  <= 1'b0;
      checked    <= 1'b0;
      quiet      <= 1'b0;
      recentres  <= 0;
      tpl_projs  <= 0;
      slips_seen <= 0;
    end else if (sfd_restart) begin
      // The grid moves by the template peak, so the window checks start over
      started    <= 1'b0;
      frozen     <= 1'b0;
      first_win  <= 1'b1;
      recentred  <= 1'b1;
      quiet      <= 1'b1;
      recentres  <= recentres + 1;
      tpl_projs  <= 0;
      slips_seen <= 0;
    end else begin
      if (sfd_proj_valid && sfd_proj_tpl) tpl_projs <= tpl_projs + 1;
      if (sfd_check_pass) checked <= 1'b1;
      if (sfd_acc_start) quiet <= 1'b0;
      if (sfd_acc_start) started <= 1'b1;
      if (sfd_commit) committed <= 1'b1;
      if (sfd_confirm || sfd_cancel) verdict <= 1'b1;
      if (sfd_acc_freeze) frozen <= 1'b1;
      if (sfd_acc_resume) frozen <= 1'b0;
      if (slip_evt) slips_seen <= slips_seen + ((slip_dir == NVU_SLIP_SKIP) ? -1 : 1);
      if (win_step) begin
        first_win    <= 1'b0;
        expect_start <= (first_win ? next_start : expect_start) + {24'd0, sym_len};
      end
    end
  end

  // Window start against the grid of the coarse peak, counting received slips
  always @(*) begin
    deviation = longint'(start_diff) - longint'(slips_seen);
  end

  // ==========================================================================
  // Frame verdicts
  // ==========================================================================
  a_confirm_after_commit :
  assert property (@(posedge clk) disable iff (!rst_n) sfd_confirm |-> committed)
  else $error("sfd: confirm without commit");

  a_one_verdict :
  assert property (@(posedge clk) disable iff (!rst_n) (sfd_confirm || sfd_cancel) |-> !verdict && !(sfd_confirm && sfd_cancel))
  else $error("sfd: second verdict in one frame");

  a_one_commit :
  assert property (@(posedge clk) disable iff (!rst_n) sfd_commit |-> !committed && !verdict)
  else $error("sfd: second commit in one frame");

  a_one_start :
  assert property (@(posedge clk) disable iff (!rst_n) sfd_acc_start |-> !started)
  else $error("sfd: second accumulation start on one window grid");

  // ==========================================================================
  // RMARKER slip flag
  // ==========================================================================
  // The two latest accepted slips, stamped with the undelayed stream position
  reg [32:0] slip_time[2];
  reg slip_skip[2];
  reg [1:0] slip_known;
  wire [29:0] slip_cyc = acq_corr_cyc + 30'(NVU_ACQ_CORR_LAT);
  wire [32:0] skip_sample = sfd_rmarker[39:7] + 33'd1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slip_known <= 2'b00;
    end else if (slip_evt) begin
      slip_time[1] <= slip_time[0];
      slip_skip[1] <= slip_skip[0];
      slip_time[0] <= {slip_cyc, cfo_slip_lane};
      slip_skip[0] <= (slip_dir == NVU_SLIP_SKIP);
      slip_known   <= {slip_known[0], 1'b1};
    end
  end

  wire own_skip_seen = (slip_known[0] && slip_skip[0] && slip_time[0] == skip_sample) ||
                       (slip_known[1] && slip_skip[1] && slip_time[1] == skip_sample);

  a_rmarker_skip :
  assert property (@(posedge clk) disable iff (!rst_n)
    (sfd_rmarker_skip && (sfd_commit || !$past(sfd_rmarker_skip))) |-> own_skip_seen)
  else $error("sfd: RMARKER skip flag at %0d without a SKIP at sample %0d", sfd_rmarker[39:7],
              skip_sample);

  c_rmarker_skip :
  cover property (@(posedge clk) disable iff (!rst_n) sfd_rmarker_skip && !$past(sfd_rmarker_skip));

  // ==========================================================================
  // Detection check
  // ==========================================================================
  a_check_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
    (sfd_check_pass || sfd_restart || sfd_abandon) |->
      sfd_check_pend && $onehot({sfd_check_pass, sfd_restart, sfd_abandon}))
  else $error("sfd: check verdict without a pending check or more than one");

  // Noise test of every look, recomputed from the taps that the scan reads.
  // The count n and the window power sum Q are the unit's own, because the
  // taps alone do not give Q.
  longint scan_power[32];
  longint scan_energy;
  longint scan_pair;
  longint scan_scatter;
  longint scan_quiet;
  int scan_start;
  int scan_peak;
  bit scan_found;

  always @(posedge clk) begin
    if (det_scan) begin
      for (int lane = 0; lane < 4; lane++) begin
        automatic longint re = longint'($signed(det_tpl_i[lane*18+:18]));
        automatic longint im = longint'($signed(det_tpl_q[lane*18+:18]));
        scan_power[4*det_step+lane] <= re * re + im * im;
      end
    end
  end

  always @(*) begin
    scan_energy = 0;
    scan_pair = 0;
    scan_start = 0;
    scan_quiet = 0;
    for (int t = 0; t < 32; t++) begin
      scan_energy += scan_power[t];
      if (t > 0 && scan_power[t-1] + scan_power[t] > scan_pair) begin
        scan_pair = scan_power[t-1] + scan_power[t];
        scan_start = t - 1;
      end
    end
    for (int group = 0; group < 8; group++) begin
      automatic longint sum = scan_power[4*group] + scan_power[4*group+1] + scan_power[4*group+2]
                              + scan_power[4*group+3];
      if (group == 0 || sum < scan_quiet) scan_quiet = sum;
    end
    scan_peak = (scan_power[scan_start+1] > scan_power[scan_start]) ? scan_start + 1 : scan_start;
    scan_scatter = longint'(det_count) * longint'(det_window_power) - scan_energy;
    scan_found = scan_pair > 0 &&
                 (256 * (longint'(det_count) - 1) * scan_pair >= longint'(det_factor) * scan_scatter ||
                  240 * scan_pair >= longint'(det_factor) * (scan_energy - scan_pair)) &&
                 NVU_SFD_DET_QUIET * scan_quiet <= scan_pair;
  end

  a_check_noise :
  assert property (@(posedge clk) disable iff (!rst_n)
    det_verdict |-> det_found == scan_found && det_tap == 5'(scan_peak))
  else $error("sfd: check found %0d at tap %0d, expected %0d at tap %0d (pair %0d at tap %0d, n %0d, scatter %0d, quiet group %0d)",
              det_found, det_tap, scan_found, scan_peak, scan_pair, scan_start, det_count, scan_scatter,
              scan_quiet);

  // Energy of the look and sign of V
  a_check_energy :
  assert property (@(posedge clk) disable iff (!rst_n)
    det_verdict |-> longint'(det_energy) == scan_energy && scan_scatter >= 0)
  else $error("sfd: check energy %0d, taps give %0d, scatter %0d", det_energy, scan_energy,
              scan_scatter);

  a_check_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    det_verdict |-> det_count >= 7'(NVU_SFD_DET_SYMS_MIN) && det_count >= det_syms)
  else $error("sfd: look at a template of %0d windows with SYMS %0d", det_count, det_syms);

  a_check_pend :
  assert property (@(posedge clk) disable iff (!rst_n) sfd_check_pend |-> sfd_active)
  else $error("sfd: check pending while idle");

  a_check_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    (sfd_acc_freeze || sfd_commit || sfd_confirm) |-> checked)
  else $error("sfd: preamble end or SFD before the detection check passed");

  a_recentre_limit :
  assert property (@(posedge clk) disable iff (!rst_n) sfd_restart |-> recentres < NVU_SFD_RECENTRE_MAX)
  else $error("sfd: re-centre past the limit");

  // Before any re-centre an abandon means no path, so a second look on a
  // template of 2 SYMS must have come first. The FIRST window is projected
  // onto the previous window and is not counted.
  a_check_again :
  assert property (@(posedge clk) disable iff (!rst_n)
    (sfd_abandon && recentres == 0 && det_syms <= 7'd32) |-> tpl_projs >= 2 * det_syms - 1)
  else $error("sfd: abandon after %0d template projections with SYMS %0d", tpl_projs, det_syms);

  a_restart_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    (quiet || sfd_restart) |-> !sfd_acc_freeze && !sfd_acc_resume && !sfd_commit)
  else $error("sfd: CIR command between a re-centre and the next start");

  // ==========================================================================
  // CIR commands
  // ==========================================================================
  a_freeze_order :
  assert property (@(posedge clk) disable iff (!rst_n) sfd_acc_freeze |-> started && !frozen && !sfd_acc_resume)
  else $error("sfd: freeze out of order");

  a_resume_order :
  assert property (@(posedge clk) disable iff (!rst_n) sfd_acc_resume |-> started && frozen)
  else $error("sfd: resume without a freeze");

  // ==========================================================================
  // Window position
  // ==========================================================================
  a_chunk_seq :
  assert property (@(posedge clk) disable iff (!rst_n) (chunk_valid && chunk_idx != 2'd0) |-> $past(
      chunk_valid
  ) && ($past(
      chunk_idx
  ) == chunk_idx - 2'd1))
  else $error("sfd: window chunks out of sequence");

  a_window_step :
  assert property (@(posedge clk) disable iff (!rst_n) (win_step && !first_win) |-> (deviation >= -1) && (deviation <= 1))
  else $error("sfd: window start off its symbol grid");

  a_window_drift :
  assert property (@(posedge clk) disable iff (!rst_n)
    (win_step && first_win && !recentred) |-> ((next_start + NVU_SFD_PRE - seek_peak) % {24'd0, sym_len} <= 33'd1) ||
                                ((next_start + NVU_SFD_PRE - seek_peak) % {24'd0, sym_len} == {24'd0, sym_len} - 33'd1))
  else $error("sfd: first window not at the coarse peak plus the lead");

  // ==========================================================================
  // DIFF projections
  // ==========================================================================
  // The DIFF projection is recomputed from the last two complete windows of
  // the chunk stream over taps DIFF_LO to DIFF_HI, so a product of any other
  // tap shows up as a mismatch. A window cut short by a stream gap leaves the
  // template partly written, and the next projection goes unchecked.
  longint window_i[NVU_SFD_TAPS];
  longint window_q[NVU_SFD_TAPS];
  longint last_i[NVU_SFD_TAPS];
  longint last_q[NVU_SFD_TAPS];
  longint prev_i[NVU_SFD_TAPS];
  longint prev_q[NVU_SFD_TAPS];
  bit last_whole;
  bit prev_whole;
  int next_chunk;
  int chunk_tap;
  longint diff_re;
  longint diff_im;
  longint diff_expect_i;
  longint diff_expect_q;

  function automatic longint sample(input [95:0] lanes, int lane);
    return longint'($signed(lanes[lane*NVU_CORR_W+:NVU_CORR_W]));
  endfunction

  function automatic longint proj_out(longint value);
    longint shifted = value >>> NVU_SFD_PROJ_SHIFT;
    if (shifted > 64'sd8388607) return 64'sd8388607;
    if (shifted < -64'sd8388608) return -64'sd8388608;
    return shifted;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_whole <= 1'b0;
      prev_whole <= 1'b0;
      next_chunk <= 0;
    end else if (chunk_valid) begin
      for (int lane = 0; lane < NVU_LANES; lane++) begin
        chunk_tap = 8 * int'(chunk_idx) + lane;
        window_i[chunk_tap] <= sample(chunk_i, lane);
        window_q[chunk_tap] <= sample(chunk_q, lane);
      end
      if (chunk_idx == 2'd0 && next_chunk != 0) last_whole <= 1'b0;
      next_chunk <= (chunk_idx == 2'd3) ? 0 : int'(chunk_idx) + 1;
      if (chunk_idx == 2'd3) begin
        for (int t = 0; t < NVU_SFD_TAPS; t++) begin
          prev_i[t] <= last_i[t];
          prev_q[t] <= last_q[t];
          last_i[t] <= (t >= 24) ? sample(chunk_i, t - 24) : window_i[t];
          last_q[t] <= (t >= 24) ? sample(chunk_q, t - 24) : window_q[t];
        end
        prev_whole <= last_whole;
        last_whole <= (next_chunk == 3);
      end
    end
  end

  always @(*) begin
    diff_re = 0;
    diff_im = 0;
    for (int t = NVU_SFD_DIFF_LO; t <= NVU_SFD_DIFF_HI; t++) begin
      diff_re += prev_i[t] * last_i[t] + prev_q[t] * last_q[t];
      diff_im += prev_i[t] * last_q[t] - prev_q[t] * last_i[t];
    end
    diff_expect_i = proj_out(diff_re);
    diff_expect_q = proj_out(diff_im);
  end

  a_diff_taps :
  assert property (@(posedge clk) disable iff (!rst_n)
    (sfd_proj_valid && !sfd_proj_tpl && last_whole && prev_whole) |->
      longint'($signed(sfd_proj_i)) == diff_expect_i && longint'($signed(sfd_proj_q)) == diff_expect_q)
  else $error("sfd: DIFF projection %0d %0d, taps %0d to %0d give %0d %0d", $signed(sfd_proj_i),
              $signed(sfd_proj_q), NVU_SFD_DIFF_LO, NVU_SFD_DIFF_HI, diff_expect_i, diff_expect_q);

  // ==========================================================================
  // SFD symbols in the CIR
  // ==========================================================================
  // A preamble end at window symbol u bars symbols u+1 on from the CIR until a
  // resume decided at symbol v, which reopens it from v+1. The queue can hold
  // commands while older ones wait, so the barred ranges are kept per frame.
  bit barred[int];
  bit bar_open;
  int bar_from;
  int entered_sym;
  bit entered_barred;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      barred.delete();
      bar_open <= 1'b0;
      bar_from <= 0;
    end else if (seek_go || seq_abort || sfd_restart) begin
      barred.delete();
      bar_open <= 1'b0;
    end else if (cmd_freeze) begin
      bar_open <= 1'b1;
      bar_from <= int'(cmd_sym) + 1;
    end else if (cmd_resume && bar_open) begin
      for (int s = bar_from; s <= int'(cmd_sym); s++) barred[s & 16'hffff] = 1'b1;
      bar_open <= 1'b0;
    end
  end

  always @(*) begin
    entered_sym    = int'(cir_sym);
    entered_barred = barred.exists(entered_sym) ||
                     (bar_open && (((entered_sym - bar_from) & 16'h8000) == 0));
  end

  a_one_sfd_symbol :
  assert property (@(posedge clk) disable iff (!rst_n) cir_entered |-> !entered_barred)
  else $error("sfd: CIR symbol %0d entered after the preamble end", entered_sym);

  a_command_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    (cmd_freeze || cmd_resume) |-> (cmd_level < NVU_SFD_CMD_DEPTH))
  else $error("sfd: CIR command queue full");

  // ==========================================================================
  // Abort
  // ==========================================================================
  a_abort_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_abort |=> !sfd_active && !win_track && !sfd_acc_start && !sfd_acc_freeze && !sfd_acc_resume &&
                  !sfd_commit && !sfd_confirm && !sfd_cancel)
  else $error("sfd: not idle after abort");

  // ==========================================================================
  // Weights of the last symbols
  // ==========================================================================
  // Weight marks sit on entered symbols only, one kind each, and take out of
  // the count exactly what the coherent count takes out.
  int weight_loss;
  int weight_count;

  always @(*) begin
    weight_loss  = 2 * $countones(sfd_acc_neg) + $countones(sfd_acc_zero);
    weight_count = int'(snap_cnt) - weight_loss;
    if (weight_count < 0) weight_count = 0;
  end

  a_weight_marks :
  assert property (@(posedge clk) disable iff (!rst_n)
    sfd_acc_wt |-> (sfd_acc_neg & sfd_acc_zero) == 16'd0 && ((sfd_acc_neg | sfd_acc_zero) & ~snap_hist) == 16'd0)
  else $error("sfd: weight marks %h %h outside the entered symbols %h", sfd_acc_neg, sfd_acc_zero,
              snap_hist);

  a_weight_total :
  assert property (@(posedge clk) disable iff (!rst_n)
    sfd_acc_wt |=> int'(sfd_acc_count) == $past(weight_count))
  else $error("sfd: count %0d against the weight marks", sfd_acc_count);

  // ==========================================================================
  // Soft commit
  // ==========================================================================
  // The soft test is recomputed from the soft values with wide integers, in
  // table order rather than through the history registers of the design.
  longint soft_hist[$];
  longint energy_hist[$];
  logic [40:0] energy_prev;
  int tpl_decisions;

  always @(posedge clk) energy_prev <= last_energy;
  longint soft_expect_sum;
  int soft_len;
  int soft_nonzero;

  function automatic int table_element(int j);
    case (sfd_tbl[2*j+:2])
      2'b01:   return 1;
      2'b11:   return -1;
      default: return 0;
    endcase
  endfunction

  function automatic longint soft_term(int element, longint value);
    if (element == 0) return (value < 0) ? value : -value;
    return element * value;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      soft_hist.delete();
      tpl_decisions <= 0;
    end else if (hist_clear) begin
      soft_hist.delete();
      energy_hist.delete();
      tpl_decisions <= 0;
    end else if (hist_shift) begin
      soft_hist.push_front(longint'($signed(dec_y)));
      energy_hist.push_front(longint'(energy_prev));
      if (soft_hist.size() > NVU_SFD_MAX + 1) void'(soft_hist.pop_back());
      if (energy_hist.size() > NVU_SFD_MAX + 1) void'(energy_hist.pop_back());
      if (dec_tpl) tpl_decisions <= tpl_decisions + 1;
    end
  end

  always @(*) begin
    soft_len = sfd_long ? 16 : 8;
    soft_nonzero = 0;
    soft_expect_sum = soft_term(table_element(soft_len - 2), longint'($signed(dec_y)));
    for (int j = 0; j < soft_len - 1; j++) begin
      if (table_element(j) != 0) soft_nonzero++;
    end
    for (int j = 0; j < soft_len - 2; j++) begin
      if (soft_len - 3 - j < soft_hist.size())
        soft_expect_sum += soft_term(table_element(j), soft_hist[soft_len-3-j]);
    end
  end

  a_soft_ready :
  assert property (@(posedge clk) disable iff (!rst_n) dec_valid |-> !$past(soft_busy))
  else $error("sfd: decision while the soft sum settles");

  a_soft_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_valid |-> dec_soft == (256 * soft_expect_sum >=
                               longint'(soft_field) * soft_nonzero * longint'($past(last_energy))))
  else $error("sfd: soft test %0d against the sum %0d", dec_soft, soft_expect_sum);

  // Confirm guard, taken in the cycle after the verdict decision, when the
  // history holds the verdict symbol in entry 0, the commit symbol in 1 and
  // the preamble symbol before the SFD in entry S
  longint guard_sum[3];
  longint guard_y;
  longint guard_e;
  int guard_h;
  bit guard_ok;

  function automatic longint value_at(int back);
    return (back < soft_hist.size()) ? soft_hist[back] : 0;
  endfunction

  always @(*) begin
    guard_h = 0;
    for (int j = 0; j < soft_len; j++) if (table_element(j) != 0) guard_h = j;
    for (int a = 0; a < 3; a++) begin
      guard_sum[a] = 0;
      for (int j = 0; j < soft_len - 1; j++)
        guard_sum[a] += soft_term(table_element(j), value_at(soft_len - 2 - j + a));
    end
    guard_y  = table_element(guard_h) * value_at(soft_len - 1 - guard_h);
    guard_e  = (energy_hist.size() > 1) ? energy_hist[1] : 0;
    guard_ok = (guard_h == soft_len - 1 ||
                (256 * value_at(0) <= longint'(tern_field) * energy_hist[0] &&
                 256 * value_at(0) >= -longint'(tern_field) * energy_hist[0])) &&
               (256 * guard_y >= NVU_SFD_CONF_FRAC * guard_e) &&
               (256 * value_at(soft_len) >= NVU_SFD_PRE_FRAC * guard_e) &&
               (256 * (guard_sum[1] - guard_sum[2]) >= NVU_SFD_ALIGN_GAP * guard_e) &&
               (256 * (guard_sum[1] - guard_sum[0]) >= NVU_SFD_ALIGN_GAP * guard_e);
  end

  a_confirm_guard :
  assert property (@(posedge clk) disable iff (!rst_n)
    (committed && !verdict && soft_field != 8'd0 && $past(dec_valid) && !$past(seq_abort)
     && $past(sfd_active)) |-> sfd_confirm == guard_ok)
  else $error("sfd: confirm %0d against the guard, sums %0d %0d %0d, confirm value %0d", sfd_confirm,
              guard_sum[2], guard_sum[1], guard_sum[0], guard_y);

  a_soft_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    (sfd_commit && soft_field != 8'd0) |-> tpl_decisions >= soft_len)
  else $error("sfd: soft commit after %0d template decisions", tpl_decisions);

endmodule

bind nvu_sfd nvu_sfd_chk u_sfd_chk (
    .*,
    .snap_hist (u_rec.snap_hist_q),
    .snap_cnt  (u_rec.snap_cnt_q),
    .soft_field (u_ctrl.soft_q),
    .tern_field (u_ctrl.thr_tern),
    .det_scan   (u_det.scan_q),
    .det_verdict(u_det.verdict),
    .det_found  (u_det.found),
    .det_tap    (u_det.d_tap_q),
    .det_count  (u_det.count_q),
    .det_energy (u_det.energy_q),
    .det_window_power(u_det.window_power_q)
);
