// ============================================================================
// nvu_tb_e2e_levels.sv : statistics, acquisition and signal-level tests
// ============================================================================

// ============================================================================
// Statistics of a reception that fails after its SFD
// ============================================================================
// A long frame is received first, so its ACC_COUNT differs from any count
// that the short frame after it can reach. The short frame loses its PHR to
// a noise burst and must report its own coherent count.
task automatic test_acc_phr_fail();
  data_result_t r;
  longint       rmarker;
  logic [31:0]  acc_long;
  logic [31:0]  acc_fail;
  int           long_psr;
  int           short_psr;
  real          ppm;

  if (!$value$plusargs("longpsr=%d", long_psr)) long_psr = 220;
  short_psr = psr;
  if (!$value$plusargs("ppm=%f", ppm)) ppm = 0.0;
  draw_payload(20);

  // long frame, received
  psr = long_psr;
  data_setup("acc_long");
  set_offset(ppm);
  mode_name = data_mode();
  data_frame("acc_long", r, rmarker);
  check_data_rx(r, "acc_long");
  rd(TAG, NVU_REG_ACC_COUNT, acc_long);
  check_true("acc_long: ACC_COUNT of the long frame above the short frame's bound",
             acc_long[12:0] > short_psr + 1 && acc_long[12:0] <= long_psr + 1,
             $sformatf("ACC_COUNT 0x%08h", acc_long));
  clear_events(TAG);
  clear_events(ANCHOR);

  // short frame, PHR lost
  psr = short_psr;
  pick_shift();
  draw_payload(20);
  configure_data(ANCHOR);
  configure_data(TAG);
  load_payload(ANCHOR);
  mode_name = data_mode();
  start_rx(TAG);
  send_frame(ANCHOR, data_lead(), rmarker);
  trace($sformatf("#send acc_fail %0d", rmarker));
  fork
    check_data_tx(ANCHOR, rmarker, "acc_fail");
    collect_data(TAG, data_limit(), r);
    noise_burst(4, 24, 300.0, rmarker, 1);
  join
  trace_rx(TAG, r, "acc_fail");
  rd(TAG, NVU_REG_ACC_COUNT, acc_fail);
  check_true("acc_fail: PHR_ERR with a failed set holding statistics",
             r.events[NVU_EVT_PHR_ERR] && r.frame[NVU_RES_FAILED]
             && r.frame[NVU_RES_STATS_VALID] && !r.rx_info[17],
             $sformatf("events 0x%0h, RES_FRAME 0x%08h, RX_INFO 0x%08h", r.events, r.frame,
                       r.rx_info));
  check_true($sformatf("acc_fail: ACC_COUNT of the failed frame within PSR + 1 = %0d",
                       short_psr + 1), acc_fail[12:0] <= short_psr + 1,
             $sformatf("%0d coherent, %0d skipped, previous frame %0d", acc_fail[12:0],
                       acc_fail[28:16], acc_long[12:0]));
  $display("acc_fail: ACC_COUNT %0d coherent, %0d skipped, previous frame %0d", acc_fail[12:0],
           acc_fail[28:16], acc_long[12:0]);
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic run_levels_test(string name);
  case (name)
    "levels_acc_phr": test_acc_phr_fail();
    default:          fail("test name", "a known test", name);
  endcase
endtask
