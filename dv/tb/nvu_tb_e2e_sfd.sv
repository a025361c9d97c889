// ============================================================================
// nvu_tb_e2e_sfd.sv : SFD rule tests with the SFD port trace
// ============================================================================
// Included in the test class of nvu_tb_e2e after nvu_tb_e2e_accuracy.sv.

localparam logic [31:0] SFD_RULE_SOFT = 32'h6000_0040;
localparam int          SFD_RULE_ERRS = 1;

// ============================================================================
// Shared steps
// ============================================================================
function automatic logic [31:0] zero_last(logic [31:0] table_words);
  logic [31:0] result;
  result = table_words;
  result[2*(sfd_symbols()-1)+:2] = NVU_TERN_ZERO;
  return result;
endfunction

// The SFD port trace with the correlator stream and without the ADC samples,
// which the SFD check does not need
function automatic void sfd_trace_on(bit on);
  dump_adc[TAG]   = on;
  adc_lines[TAG]  = !on;
  sfd_stream[TAG] = on;
endfunction

// TX_DONE and the pulse count of a sent frame. check_tx takes the last pulse
// to lie in the last symbol, which a last element of 0 leaves silent.
task automatic sent_frame(string label, logic [31:0] tx_table);
  bit     seen;
  longint expected;
  int     nonzero;
  wait_events(ANCHOR, 1 << NVU_EVT_TX_DONE, frame_cycles() + 4000, seen);
  check_true({label, ": TX_DONE"}, seen, $sformatf("events 0x%0h", events_of(ANCHOR)));
  events[ANCHOR] &= ~(32'h1 << NVU_EVT_TX_DONE);
  nonzero = 0;
  for (int i = 0; i < lc(); i++) if (code_words[2*i] == 1'b1) nonzero++;
  expected = longint'(psr) * nonzero;
  for (int j = 0; j < sfd_symbols(); j++) if (tx_table[2*j] == 1'b1) expected += nonzero;
  check_eq({label, ": pulse count"}, expected, tx_pulses[ANCHOR]);
endtask

// One frame under an SFD rule with its own receive and transmit tables.
// good says whether the last SFD symbol matches the receiver's table.
task automatic last_symbol_frame(string label, logic [31:0] sfd_cfg, logic [31:0] rx_table,
                                 logic [31:0] tx_table, bit good);
  rx_result_t  r;
  longint      rmarker;
  logic [31:0] kept;
  logic [31:0] before_frame;

  kept = rx_sfd_table;
  rx_sfd_table = rx_table;
  tx_sfd_table = tx_table;
  configure(ANCHOR);
  configure(TAG);
  wr(TAG, NVU_REG_SFD_CFG, sfd_cfg);
  rd(TAG, NVU_REG_RES_FRAME, before_frame);
  trace($sformatf("#sfdcase %s cfg %08h rx %08h tx %08h expect %s", label, sfd_cfg, rx_table,
                  tx_table, good ? "confirm" : "cancel"));
  start_rx(TAG);
  send_frame(ANCHOR, frame_lead(), rmarker);
  trace($sformatf("#send %s %0d", label, rmarker));
  fork
    sent_frame(label, tx_table);
    collect_rx(TAG, rx_limit(), r);
  join

  if (good) check_rx(TAG, ANCHOR, rmarker, r, label);
  else begin
    check_true({label, ": wrong last SFD symbol raises SFD_FAIL"},
               r.events[NVU_EVT_SFD_FAIL] && !r.events[NVU_EVT_RX_DONE]
               && !r.events[NVU_EVT_SFD], $sformatf("events 0x%0h", r.events));
    check_true({label, ": failed set without timestamps"}, r.frame[NVU_RES_FAILED]
               && !r.frame[NVU_RES_TS_VALID] && !r.frame[NVU_RES_IS_TX],
               $sformatf("RES_FRAME 0x%08h", r.frame));
    check_eq({label, ": one set opened by the cancelled frame"},
             (before_frame[15:0] + 1) & 16'hFFFF, longint'(r.frame[15:0]));
    check_true({label, ": cancelled frame publishes no CIR"}, !r.events[NVU_EVT_CIR_PUB]
               && !r.events[NVU_EVT_TS_READY], $sformatf("events 0x%0h", r.events));
  end
  $display("%s: SFD_CFG %08h, RX table %08h, TX table %08h, events 0x%0h", label, sfd_cfg,
           rx_table, tx_table, r.events);

  if (!r.done) begin
    wr(TAG, NVU_REG_CTRL, 32'(1 << NVU_CTRL_ABORT));
    repeat (20) @(posedge clk);
  end
  clear_events(TAG);
  clear_events(ANCHOR);
  rx_sfd_table = kept;
  tx_sfd_table = kept;
endtask

// ============================================================================
// Wrong last SFD symbol under both rules
// ============================================================================
// Under the soft rule a last symbol of the wrong polarity and a pulse where
// the table holds 0 must both cancel the frame. The mismatch rule runs the
// same pair for comparison, with ERRS from +errs=N (1 by default). +pnr=N sets
// the accumulated-CIR PNR in dB at the target amplitude, the bench's default
// noise otherwise.
task automatic test_sfd_last();
  logic [31:0] table_words;
  logic [31:0] hard_cfg;
  real         pnr;
  int          errs;

  if (!$value$plusargs("errs=%d", errs)) errs = SFD_RULE_ERRS;
  hard_cfg = 32'(errs) << NVU_SFD_ERRS_LSB;
  if ($value$plusargs("pnr=%f", pnr)) begin
    amplitude   = TARGET_AMPLITUDE;
    acq_cfar    = TARGET_CFAR;
    noise_sigma = pnr_sigma(pnr, real'(TARGET_ACC));
  end
  pick_shift();
  draw_antenna_delays();
  draw_channel(1, 0.0);
  for (int d = 0; d < 2; d++) check_time_base(d);
  trace_channel("sfd_last");
  table_words = rx_sfd_table;

  sfd_trace_on(1'b1);
  last_symbol_frame("soft_flip", SFD_RULE_SOFT, table_words, flip_last(table_words), 1'b0);
  last_symbol_frame("soft_good", SFD_RULE_SOFT, table_words, table_words, 1'b1);
  last_symbol_frame("soft_zero_sent", SFD_RULE_SOFT, zero_last(table_words), table_words, 1'b0);
  last_symbol_frame("soft_zero_good", SFD_RULE_SOFT, zero_last(table_words),
                    zero_last(table_words), 1'b1);
  last_symbol_frame("hard_flip", hard_cfg, table_words, flip_last(table_words), 1'b0);
  last_symbol_frame("hard_good", hard_cfg, table_words, table_words, 1'b1);
  sfd_trace_on(1'b0);
endtask

// ============================================================================
// Soft-rule runs of the accuracy list with the SFD port trace
// ============================================================================
task automatic test_sfd_clean_traced();
  sfd_trace_on(1'b1);
  test_sfd_clean();
  sfd_trace_on(1'b0);
endtask

task automatic test_sfd_burst_traced();
  sfd_trace_on(1'b1);
  test_sfd_burst();
  sfd_trace_on(1'b0);
endtask
