// ============================================================================
// nvu_tb_e2e_gears.sv : payload frames across the CFO_CFG gain field
// ============================================================================

// ============================================================================
// Gain pairs
// ============================================================================
typedef struct {
  int  kp;
  int  ki;
  bit  fixed;
  real ppm;
} gear_case_t;

// Pairs of +pairs=KP:KI[:PPM],... in order, an offset given only where it is
// fixed, or the corners of the legal field without the argument. Field values
// 1 to 15 are accepted, so the mapping of KP 1 and KI 1 to 3 can be run.
function automatic void gear_cases(output gear_case_t cases[$]);
  string text;
  int    start;
  cases.delete();
  if (!$value$plusargs("pairs=%s", text)) text = "2:4,3:4,8:4,15:4,2:15,9:15,15:15,5:6,11:8,15:10";
  start = 0;
  for (int i = 0; i <= text.len(); i++) begin
    gear_case_t item;
    string      field;
    int         count;
    int         colons;
    if (i < text.len() && text.getc(i) != ",") continue;
    field = text.substr(start, i - 1);
    start = i + 1;
    colons = 0;
    for (int j = 0; j < field.len(); j++) if (field.getc(j) == ":") colons++;

    // a format longer than the field makes $sscanf return -1
    item.ppm   = 0.0;
    item.fixed = (colons == 2);
    if (item.fixed) count = $sscanf(field, "%d:%d:%f", item.kp, item.ki, item.ppm);
    else count = $sscanf(field, "%d:%d", item.kp, item.ki);
    check_true({"loop_gears: nonzero field values in +pairs ", field},
               count == colons + 1 && count >= 2 && item.kp >= 1 && item.kp <= 15
               && item.ki >= 1 && item.ki <= 15, $sformatf("%0d fields", count));
    if (count == colons + 1 && count >= 2) cases.push_back(item);
  end
endfunction

// Frame timeout that ends a frame lost before its SFD, after the longest
// reception of the present mode and payload
function automatic int gears_fto();
  return data_lead() + int'((shr_samples() + tail_samples()) / 8) + 2000;
endfunction

// ============================================================================
// Payload frames at the pairs
// ============================================================================
// Every pair of +pairs runs +repeat=N times (1 unless given) at the rates of
// +rate=N, 0 or 1, or both in turn with 2. Payloads of +minlen=N to
// +maxlen=N octets (68 to 100), noise +sigma=N (1.5) at amplitude 40, one
// path, the soft SFD rule, no SFD timeout and a frame timeout. Offsets not
// given in +pairs are drawn within +-+span=N ppm (40). Every frame must be
// received with its payload and the timestamp and offset of check_rx. A
// #gains line gives the pair of each frame to the data-loop replay.
task automatic test_loop_gears();
  gear_case_t cases[$];
  data_result_t d;
  longint       rmarker;
  int           repeats;
  int           rates;
  int           shortest;
  int           longest;
  int           frame;
  real          span;

  if (!$value$plusargs("repeat=%d", repeats)) repeats = 1;
  if (!$value$plusargs("rate=%d", rates)) rates = 2;
  if (!$value$plusargs("minlen=%d", shortest)) shortest = 68;
  if (!$value$plusargs("maxlen=%d", longest)) longest = 100;
  if (!$value$plusargs("span=%f", span)) span = 40.0;
  if (!$value$plusargs("sigma=%f", noise_sigma)) noise_sigma = 1.5;
  gear_cases(cases);
  rate_high = (rates == 1);
  draw_payload(longest);
  data_setup("loop_gears");
  frame = 0;

  for (int r = 0; r < repeats; r++)
    foreach (cases[c])
      for (int rate = 0; rate < 2; rate++) begin
        string label;
        real   ppm;
        if (rates != 2 && rate != rates) continue;
        label = $sformatf("gears%0d", frame++);
        ppm   = cases[c].fixed ? cases[c].ppm
                               : span * (2.0 * real'($urandom_range(100000)) / 100000.0 - 1.0);
        rate_high = rate;
        draw_payload(int'($urandom_range(longest, shortest)));
        mode_name = data_mode();
        configure_data(ANCHOR);
        configure_data(TAG, 0, 0, 0, gears_fto());
        wr(TAG, NVU_REG_SFD_CFG, SFD_RULE_SOFT);
        wr(TAG, NVU_REG_CFO_CFG,
           (32'(cases[c].ki) << 20) | (32'(cases[c].kp) << 16) | 32'(cfo_scale()));
        wr(TAG, NVU_REG_CTRL, 32'(1 << NVU_CTRL_COMMIT));
        load_payload(ANCHOR);
        ranges_channel(ppm, label);
        trace($sformatf("#gains %s kp %0d ki %0d", label, cases[c].kp, cases[c].ki));
        data_frame(label, d, rmarker);
        $display("%s: KP %0d, KI %0d, %.2f ppm, rate %0d, %0d octets, RX_INFO 0x%05h", label,
                 cases[c].kp, cases[c].ki, ppm, rate, payload_len, d.rx_info[19:0]);
        ranges_data_check(d, rmarker, label);
        settle_reception(d.done);
      end
endtask
