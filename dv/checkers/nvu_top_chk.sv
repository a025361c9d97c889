// ============================================================================
// nvu_top_chk.sv : timestamp invariants at the nvu_top ports
// ============================================================================
module nvu_top_chk (
    input logic         clk,
    input logic         rst_n,
    input logic [ 15:0] paddr,
    input logic         psel,
    input logic         penable,
    input logic         pwrite,
    input logic [ 31:0] pwdata,
    input logic [  3:0] pstrb,
    input logic [ 31:0] prdata,
    input logic         pready,
    input logic         pslverr,
    input logic         irq,
    input logic [  9:0] afe_gain,
    input logic         afe_rx_en,
    input logic         afe_tx_en,
    input logic [ 15:0] tx_pulse
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam longint TIME_MOD = 64'h100_0000_0000;
  localparam int     HISTORY  = 16;

  // ==========================================================================
  // Time base from the reset release
  // ==========================================================================
  // The logic leaves reset on the second rising edge after rst_n rises, and
  // the system time is zero in that cycle.
  int     release_edge;
  longint cycle;
  bit     reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_edge <= 0;
      cycle        <= -1;
    end else begin
      if (release_edge < 2) release_edge <= release_edge + 1;
      if (release_edge == 1) cycle <= 0;
      else if (cycle >= 0) cycle <= cycle + 1;
    end
  end

  // A bench that deposits the system time sets the offset it applied
  longint time_shift = 0;

  function automatic longint wrap(longint value);
    longint r;
    r = value % TIME_MOD;
    return (r < 0) ? r + TIME_MOD : r;
  endfunction

  function automatic longint time_of(longint at_cycle);
    return wrap(at_cycle * 1024 + time_shift);
  endfunction

  function automatic longint symbol_of(logic [31:0] mode);
    return (mode[NVU_MODE_CODE_LEN] ? 127 : 31) * (mode[NVU_MODE_PRF] ? 2 : 4);
  endfunction

  function automatic longint shr_units(logic [31:0] mode, logic [31:0] psr);
    return 128 * (longint'(psr[12:0]) + (mode[NVU_MODE_SFD_LEN] ? 16 : 8)) * symbol_of(mode);
  endfunction

  // ==========================================================================
  // Configuration seen on the APB port
  // ==========================================================================
  logic [31:0] shadow_mode;
  logic [31:0] shadow_psr;
  logic [31:0] shadow_ant;
  logic [31:0] shadow_cir;
  logic [31:0] commit_mode;
  logic [31:0] commit_psr;
  logic [31:0] commit_ant;
  logic [31:0] commit_cir;

  // Operations seen at the ports since reset, newest last
  longint tx_first   [$];   // cycle of the afe_tx_en rise
  longint tx_last    [$];   // cycle of the last afe_tx_en cycle, -1 while running
  longint tx_shr     [$];
  longint tx_ant     [$];
  longint rx_first   [$];
  longint rx_last    [$];
  longint rx_ant     [$];
  longint rx_peak    [$];
  logic   prev_tx_en;
  logic   prev_rx_en;

  // Result reads, low word kept until its high word is read. RX results
  // are judged once a RES_FRAME read has shown an RX set with timestamps.
  longint setup_cycle;
  bit     rx_set_seen;
  logic [31:0] low_word [logic [15:0]];

  function automatic bit access_done();
    return psel && penable && pready;
  endfunction

  always @(posedge clk) begin
    if (cycle < 0) begin
      shadow_mode = 0;
      shadow_psr  = 64;
      shadow_ant  = 0;
      shadow_cir  = 32'h20;
      commit_mode = 0;
      commit_psr  = 64;
      commit_ant  = 0;
      commit_cir  = 32'h20;
      tx_first.delete();
      tx_last.delete();
      tx_shr.delete();
      tx_ant.delete();
      rx_first.delete();
      rx_last.delete();
      rx_ant.delete();
      rx_peak.delete();
      low_word.delete();
      rx_set_seen = 1'b0;
      prev_tx_en = 1'b0;
      prev_rx_en = 1'b0;
    end else begin

      // setup phase time for reads
      if (psel && !penable) setup_cycle = cycle;

      // register writes
      if (access_done() && pwrite && !pslverr) begin
        case (paddr)
          NVU_REG_MODE:    shadow_mode = pwdata;
          NVU_REG_PSR:     shadow_psr = pwdata;
          NVU_REG_ANT_DLY: shadow_ant = pwdata;
          NVU_REG_CIR_CFG: shadow_cir = pwdata;
          NVU_REG_CTRL:
          if (pwdata[NVU_CTRL_COMMIT]) begin
            commit_mode = shadow_mode;
            commit_psr  = shadow_psr;
            commit_ant  = shadow_ant;
            commit_cir  = shadow_cir;
          end
          default: ;
        endcase
      end

      // register reads
      if (access_done() && !pwrite && !pslverr) begin
        case (paddr)
          NVU_REG_SYS_TIME_LO:
          a_sys_time :
          assert (prdata == 32'(time_of(setup_cycle)))
          else $error("SYS_TIME_LO 0x%08h, time base gives 0x%08h", prdata,
                      32'(time_of(setup_cycle)));
          NVU_REG_TX_TS_LO, NVU_REG_RX_TS_LO, NVU_REG_RMARKER_LO: low_word[paddr] = prdata;
          NVU_REG_RES_FRAME:
          if (prdata[NVU_RES_TS_VALID] && !prdata[NVU_RES_IS_TX]) rx_set_seen = 1'b1;
          NVU_REG_TX_TS_HI:
          if (low_word.exists(NVU_REG_TX_TS_LO))
            check_tx_ts({prdata[7:0], low_word[NVU_REG_TX_TS_LO]});
          NVU_REG_RMARKER_HI:
          if (low_word.exists(NVU_REG_RMARKER_LO))
            check_rmarker({prdata[7:0], low_word[NVU_REG_RMARKER_LO]});
          default: ;
        endcase
      end

      // operations at the ports; a frame runs under the committed set
      if (afe_tx_en && !prev_tx_en) begin
        tx_first.push_back(cycle);
        tx_last.push_back(-1);
        tx_shr.push_back(shr_units(commit_mode, commit_psr));
        tx_ant.push_back(longint'(commit_ant[15:0]));
        if (tx_first.size() > HISTORY) begin
          void'(tx_first.pop_front());
          void'(tx_last.pop_front());
          void'(tx_shr.pop_front());
          void'(tx_ant.pop_front());
        end
      end
      if (!afe_tx_en && prev_tx_en && tx_last.size() > 0) tx_last[tx_last.size()-1] = cycle - 1;
      if (afe_rx_en && !prev_rx_en) begin
        rx_first.push_back(cycle);
        rx_last.push_back(-1);
        rx_ant.push_back(longint'(commit_ant[31:16]));
        rx_peak.push_back(longint'(commit_cir[8:0]));
        if (rx_first.size() > HISTORY) begin
          void'(rx_first.pop_front());
          void'(rx_last.pop_front());
          void'(rx_ant.pop_front());
          void'(rx_peak.pop_front());
        end
      end
      if (!afe_rx_en && prev_rx_en && rx_last.size() > 0) rx_last[rx_last.size()-1] = cycle - 1;
      prev_tx_en = afe_tx_en;
      prev_rx_en = afe_rx_en;
    end
  end

  // ==========================================================================
  // Timestamp rules
  // ==========================================================================
  // TX_TS less the antenna delay is the RMARKER, which lies the SHR span after
  // the first preamble sample, in the afe_tx_en rise cycle, and the frame
  // ends at or after its sample before the RMARKER.
  function automatic void check_tx_ts(logic [39:0] value);
    bit found;
    found = 1'b0;
    foreach (tx_first[i]) begin
      longint rmarker;
      longint first;
      rmarker = wrap(longint'(value) - tx_ant[i]);
      first   = wrap(rmarker - tx_shr[i]);
      if (first / 1024 == time_of(tx_first[i]) / 1024
          && (tx_last[i] < 0 || wrap(time_of(tx_last[i]) - wrap(rmarker - 128) / 1024 * 1024)
              < TIME_MOD / 2))
        found = 1'b1;
    end
    if (tx_first.size() > 0)
      a_tx_ts :
      assert (found)
      else $error("TX_TS 0x%010h fits no transmitted frame (first preamble cycle %0d)", value,
                  tx_first[tx_first.size()-1]);
  endfunction

  // The raw RMARKER is a sample received while the receiver ran
  function automatic void check_rmarker(logic [39:0] value);
    bit found;
    found = 1'b0;
    foreach (rx_first[i])
      if (rx_last[i] < 0 ? wrap(longint'(value) - time_of(rx_first[i])) < TIME_MOD / 2
          : wrap(longint'(value) - time_of(rx_first[i]))
            < wrap(time_of(rx_last[i] + 1) - time_of(rx_first[i])))
        found = 1'b1;
    if (rx_first.size() > 0 && rx_set_seen)
      a_rmarker_window :
      assert (found)
      else $error("RMARKER 0x%010h outside every receive window (last window from cycle %0d)",
                  value, rx_first[rx_first.size()-1]);
  endfunction

  // RX_TS plus the antenna delay lies within the CIR span from the RMARKER.
  // The pair is judged once both were read since the last receiver start.
  logic [39:0] pair_rx_ts;
  logic [39:0] pair_rmarker;
  bit          pair_ts_read;
  bit          pair_rm_read;

  function automatic void check_rx_pair();
    longint offset;
    bit     found;
    found = 1'b0;
    foreach (rx_first[i]) begin
      offset = wrap(longint'(pair_rx_ts) + rx_ant[i] + 128 * rx_peak[i] - longint'(pair_rmarker));
      if (offset <= 128 * (NVU_CIR_TAPS + 2)) found = 1'b1;
    end
    if (rx_first.size() > 0 && rx_set_seen)
      a_rx_ts_window :
      assert (found)
      else $error("RX_TS 0x%010h more than the CIR span from RMARKER 0x%010h", pair_rx_ts,
                  pair_rmarker);
    pair_ts_read = 1'b0;
    pair_rm_read = 1'b0;
  endfunction

  always @(posedge clk) begin
    if (cycle < 0 || (afe_rx_en && !prev_rx_en)) begin
      pair_ts_read = 1'b0;
      pair_rm_read = 1'b0;
    end else if (access_done() && !pwrite && !pslverr) begin
      if (paddr == NVU_REG_RMARKER_HI && low_word.exists(NVU_REG_RMARKER_LO)) begin
        pair_rmarker = {prdata[7:0], low_word[NVU_REG_RMARKER_LO]};
        pair_rm_read = 1'b1;
        if (pair_ts_read) check_rx_pair();
      end
      if (paddr == NVU_REG_RX_TS_HI && low_word.exists(NVU_REG_RX_TS_LO)) begin
        pair_rx_ts   = {prdata[7:0], low_word[NVU_REG_RX_TS_LO]};
        pair_ts_read = 1'b1;
        if (pair_rm_read) check_rx_pair();
      end
    end
  end

  // ==========================================================================
  // Port rules
  // ==========================================================================
  a_pulse_enable :
  assert property (@(posedge clk) disable iff (!rst_n) tx_pulse != 16'h0 |-> afe_tx_en)
  else $error("pulse without afe_tx_en");

  a_no_reserved_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(tx_pulse[1:0] == 2'b10 || tx_pulse[3:2] == 2'b10 || tx_pulse[5:4] == 2'b10
        || tx_pulse[7:6] == 2'b10 || tx_pulse[9:8] == 2'b10 || tx_pulse[11:10] == 2'b10
        || tx_pulse[13:12] == 2'b10 || tx_pulse[15:14] == 2'b10))
  else $error("pulse code 2'b10 driven");

  a_tx_rx_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(afe_tx_en && afe_rx_en))
  else $error("afe_tx_en and afe_rx_en together");

  a_quiet_in_reset :
  assert property (@(posedge clk) reset_seen && cycle < 0 |-> (!pready && !irq && !afe_rx_en
                                                               && !afe_tx_en && tx_pulse == 16'h0))
  else $error("ports active while the logic is in reset");

endmodule

bind nvu_top nvu_top_chk top_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .paddr    (paddr),
    .psel     (psel),
    .penable  (penable),
    .pwrite   (pwrite),
    .pwdata   (pwdata),
    .pstrb    (pstrb),
    .prdata   (prdata),
    .pready   (pready),
    .pslverr  (pslverr),
    .irq      (irq),
    .afe_gain (afe_gain),
    .afe_rx_en(afe_rx_en),
    .afe_tx_en(afe_tx_en),
    .tx_pulse (tx_pulse)
);
