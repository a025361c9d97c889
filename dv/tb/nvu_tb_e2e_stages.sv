// ============================================================================
// nvu_tb_e2e_stages.sv : data receiver under noise, traced stage by stage
// ============================================================================

// Frames at a noise level where the decoders correct errors, with the path
// amplitude, CFAR and timeouts of the target run. A frame may end with PHR_ERR
// or PAY_ERR, or be lost at the SFD, and the post-check compares every stage of
// the data receiver with the model, so the bench judges only the frame rules.
task automatic test_data_stages();
  data_result_t r;
  longint       rmarker;
  logic [31:0]  status;
  logic [31:0]  rs_corr;
  int           frames;
  int           ppm;
  int           phr_errors;
  int           pay_errors;
  int           good_frames;
  int           lost_frames;
  int           pto;
  int           sfdto;
  int           sfd_cfg;
  bit           good;
  string        verdict;

  if (!$value$plusargs("frames=%d", frames)) frames = 4;
  if (!$value$plusargs("ppm=%d", ppm)) ppm = 0;
  if (!$value$plusargs("sigma=%f", noise_sigma)) noise_sigma = 2.0;
  if (!$value$plusargs("sfdcfg=%h", sfd_cfg)) sfd_cfg = TARGET_SFD_ERRS << NVU_SFD_ERRS_LSB;
  amplitude = TARGET_AMPLITUDE;
  acq_cfar  = TARGET_CFAR;
  pto       = frame_lead() + frame_cycles();
  sfdto     = frame_cycles();

  // trace monitors on, ADC samples off
  dump_adc[TAG]  = 1'b1;
  adc_lines[TAG] = 1'b0;
  data_setup("stages", 0, pto, sfdto);
  wr(TAG, NVU_REG_SFD_CFG, 32'(sfd_cfg));
  set_offset(real'(ppm));
  trace($sformatf("#data snr amplitude %.3f sigma %.3f ppm %0d", amplitude, noise_sigma, ppm));

  phr_errors  = 0;
  pay_errors  = 0;
  good_frames = 0;
  lost_frames = 0;
  for (int k = 0; k < frames; k++) begin
    string label;
    label = $sformatf("stages%0d", k);
    if (k > 0) begin
      draw_payload(payload_len);
      load_payload(ANCHOR);
    end
    data_frame(label, r, rmarker);
    rd(TAG, NVU_REG_RS_CORR, rs_corr);
    trace($sformatf("#stages %s rs_corr %0d rx_info %0d events %0d", label, rs_corr[10:0],
                    r.rx_info, r.events));

    // frame rules of the interface
    rd(TAG, NVU_REG_STATUS, status);
    check_true({label, ": receiver idle after the frame"}, !status[NVU_STATUS_BUSY],
               $sformatf("STATUS 0x%08h", status));
    if (status[NVU_STATUS_BUSY]) begin
      wr(TAG, NVU_REG_CTRL, 32'(1 << NVU_CTRL_ABORT));
      repeat (20) @(posedge clk);
    end
    if (!r.done && !r.events[NVU_EVT_PHR_ERR]) begin
      check_true({label, ": lost frame ended by SFDTO, SFD_FAIL or PTO"},
                 (r.events & EVT_RX_FAIL) != 0 && r.frame[NVU_RES_FAILED],
                 $sformatf("events 0x%0h, RES_FRAME 0x%08h", r.events, r.frame));
      lost_frames++;
      verdict = "lost before the PHR";
    end else if (r.events[NVU_EVT_PHR_ERR]) begin
      check_true({label, ": PHR_ERR without RX_DONE or PHR valid"},
                 !r.done && !r.rx_info[17], $sformatf("events 0x%0h, RX_INFO 0x%08h",
                                                      r.events, r.rx_info));
      phr_errors++;
      verdict = "PHR_ERR";
    end else begin
      good = r.rx_info[17] && !r.rx_info[19] && !r.events[NVU_EVT_PAY_ERR];
      check_eq({label, ": RX_INFO length"}, payload_len, longint'(r.rx_info[9:0]));
      if (good) begin
        check_octets(r.octets, label);
        good_frames++;
        verdict = "payload good";
      end else begin
        pay_errors++;
        verdict = $sformatf("payload error (RX_INFO 0x%08h)", r.rx_info);
      end
    end
    $display("%s: %s, events 0x%0h", label, verdict, r.events);
    clear_events(TAG);
  end

  dump_adc[TAG]  = 1'b0;
  adc_lines[TAG] = 1'b1;
  $display("stages: %0d frames at sigma %.2f, %0d good, %0d PHR_ERR, %0d PAY_ERR, %0d lost",
           frames, noise_sigma, good_frames, phr_errors, pay_errors, lost_frames);
endtask
