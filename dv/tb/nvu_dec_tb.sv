// ============================================================================
// nvu_dec_tb.sv : unit bench for the decoders and rake weights
// ============================================================================

`timescale 1ns / 1ps

module nvu_dec_tb;

  `include "nvu_params.vh"
  `include "nvu_code_defs.vh"
  `include "nvu_sfd_defs.vh"
  `include "nvu_dem_defs.vh"

  localparam real    CLK_NS       = 16.0256;
  localparam integer WATCHDOG_CYC = 4000000;
  localparam integer DRAIN_CYC    = 2000;
  localparam integer SOFT_MAX     = 7;
  localparam integer RS_SHORT_IDLE = 120;
  localparam integer VIT_LOSS_DIV  = 10;
  localparam integer VIT_LOSS_BITS = 8;
  localparam integer VIT_SHORT_LAT = 12;
  localparam integer VIT_LONG_LAT  = 300;
  localparam integer RS_LAT        = 200;
  localparam integer FINGERS       = NVU_DEM_FINGERS;
  localparam integer TAPS          = NVU_DEM_TPL_TAPS;
  localparam integer RENEW_LAT     = 12 * FINGERS + 5;

  // ==========================================================================
  // Clock, reset and units
  // ==========================================================================
  logic       clk = 1'b0;
  logic       rst_n = 1'b1;
  logic       dem_clear = 1'b0;

  logic       vit_in_valid = 1'b0;
  logic       vit_in_first = 1'b0;
  logic       vit_in_last = 1'b0;
  logic [3:0] vit_in_pos = '0;
  logic [3:0] vit_in_pol = '0;
  logic       vit_out_valid;
  logic       vit_out_bit;
  logic       vit_out_last;
  logic       vit_busy;

  logic       rs_in_valid = 1'b0;
  logic       rs_in_first = 1'b0;
  logic [5:0] rs_in_k = '0;
  logic [5:0] rs_in_sym = '0;
  logic       rs_out_valid;
  logic [5:0] rs_out_sym;
  logic       rs_out_last;
  logic       rs_out_fail;
  logic [2:0] rs_out_nerr;
  logic       rs_busy;

  logic       crc_init = 1'b0;
  logic       crc_valid = 1'b0;
  logic [7:0] crc_octet = '0;
  logic [15:0] crc_value;
  logic       crc_zero;

  logic        wgt_start = 1'b0;
  logic        wgt_flush = 1'b0;
  logic        wgt_enable = 1'b0;
  logic        word_valid = 1'b0;
  logic [15:0] word_res = '0;
  logic [ 1:0] word_slips = '0;
  logic [15:0] res_tpl = '0;
  logic [ 4:0] tpl_addr;
  logic [47:0] tpl_data = '0;
  logic        finger_done;
  logic [FINGERS*5-1:0] finger_tap;
  logic [FINGERS*8-1:0] finger_wi;
  logic [FINGERS*8-1:0] finger_wq;
  logic [ 3:0] finger_shift;
  logic        renew_busy;
  logic        renew_start;
  logic [ 8:0] renew_disp;
  logic        renew_commit;
  logic        set_valid;
  logic [ 1:0] set_slips;
  logic [3*FINGERS*8-1:0] set_wi;
  logic [3*FINGERS*8-1:0] set_wq;

  always #(CLK_NS / 2.0) clk = ~clk;

  nvu_dem_vit u_vit (
      .clk          (clk),
      .rst_n        (rst_n),
      .dem_clear    (dem_clear),
      .vit_in_valid (vit_in_valid),
      .vit_in_first (vit_in_first),
      .vit_in_last  (vit_in_last),
      .vit_in_pos   (vit_in_pos),
      .vit_in_pol   (vit_in_pol),
      .vit_out_valid(vit_out_valid),
      .vit_out_bit  (vit_out_bit),
      .vit_out_last (vit_out_last),
      .vit_busy     (vit_busy)
  );

  nvu_dem_rs u_rs (
      .clk         (clk),
      .rst_n       (rst_n),
      .dem_clear   (dem_clear),
      .rs_in_valid (rs_in_valid),
      .rs_in_first (rs_in_first),
      .rs_in_k     (rs_in_k),
      .rs_in_sym   (rs_in_sym),
      .rs_out_valid(rs_out_valid),
      .rs_out_sym  (rs_out_sym),
      .rs_out_last (rs_out_last),
      .rs_out_fail (rs_out_fail),
      .rs_out_nerr (rs_out_nerr),
      .rs_busy     (rs_busy)
  );

  nvu_dem_crc #(
      .DATA_W(8)
  ) u_crc (
      .clk      (clk),
      .rst_n    (rst_n),
      .dem_clear(dem_clear),
      .crc_init (crc_init),
      .crc_valid(crc_valid),
      .crc_octet(crc_octet),
      .crc_value(crc_value),
      .crc_zero (crc_zero)
  );

  nvu_dem_finger u_finger (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (wgt_flush),
      .start       (wgt_start),
      .dem_tpl_addr(tpl_addr),
      .sfd_tpl_data(tpl_data),
      .done        (finger_done),
      .finger_tap  (finger_tap),
      .finger_wi   (finger_wi),
      .finger_wq   (finger_wq),
      .finger_shift(finger_shift),
      .enable      (wgt_enable),
      .word_valid  (word_valid),
      .word_res    (word_res),
      .word_slips  (word_slips),
      .cfo_res_tpl (res_tpl),
      .renew_busy  (renew_busy),
      .renew_start (renew_start),
      .renew_disp  (renew_disp),
      .renew_commit(renew_commit),
      .set_valid   (set_valid),
      .set_slips   (set_slips),
      .set_wi      (set_wi),
      .set_wq      (set_wq)
  );

  // ==========================================================================
  // Results
  // ==========================================================================
  string test_name;
  string seed_name;
  int    failures = 0;
  int    checks = 0;
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string what);
    $display("TEST FAILED: %s, seed %s, cycle %0d, %s", test_name, seed_name, cycle, what);
    failures++;
  endfunction

  function automatic void check_eq(string what, longint expected, longint seen);
    checks++;
    if (expected != seen) fail($sformatf("%s: expected %0d, seen %0d", what, expected, seen));
  endfunction

  initial begin
    #(CLK_NS * WATCHDOG_CYC);
    fail("watchdog");
    $finish;
  end

  // ==========================================================================
  // Reference coding, written from the air format
  // ==========================================================================
  function automatic logic [5:0] gf_mul_ref(logic [5:0] a, logic [5:0] b);
    logic [5:0] product = '0;
    logic [5:0] shifted = a;
    for (int i = 0; i < 6; i++) begin
      if (b[i]) product ^= shifted;
      shifted = {shifted[4:0], 1'b0} ^ (shifted[5] ? 6'h03 : 6'h00);
    end
    return product;
  endfunction

  // Parity p_7..p_0 of a message, by long division with g(x) built from its roots
  function automatic void rs_encode_ref(input int message[$], output int parity[8]);
    logic [5:0] gen[9];
    logic [5:0] root = 6'd1;
    logic [5:0] rem[8];
    logic [5:0] feedback;
    gen[0] = 6'd1;
    for (int j = 1; j < 9; j++) gen[j] = '0;
    for (int r = 1; r <= 8; r++) begin
      root = gf_mul_ref(root, 6'd2);
      for (int j = 8; j > 0; j--) gen[j] = gen[j] ^ gf_mul_ref(gen[j-1], root);
    end
    foreach (rem[j]) rem[j] = '0;
    foreach (message[i]) begin
      feedback = 6'(message[i]) ^ rem[0];
      for (int j = 0; j < 7; j++) rem[j] = rem[j+1] ^ gf_mul_ref(feedback, gen[j+1]);
      rem[7] = gf_mul_ref(feedback, gen[8]);
    end
    foreach (rem[j]) parity[j] = rem[j];
  endfunction

  function automatic void conv_encode_ref(input bit bits[$], output bit pos[$], output bit pol[$]);
    bit [5:0] mem = '0;
    pos = {};
    pol = {};
    foreach (bits[k]) begin
      pos.push_back(bits[k] ^ mem[1] ^ mem[2] ^ mem[4] ^ mem[5]);
      pol.push_back(bits[k] ^ mem[0] ^ mem[1] ^ mem[2] ^ mem[5]);
      mem = {mem[4:0], bits[k]};
    end
  endfunction

  // Maximum-likelihood decision over the whole block, ending in state 0, with the
  // decoder's cost (-m for a coded 1, m for a coded 0) and ties to the lower state
  function automatic void viterbi_ref(input int pos_soft[$], input int pol_soft[$],
                                      output bit bits[$]);
    int metric[64];
    int next_metric[64];
    bit [63:0] choice[$];
    bit [63:0] word;
    int state;
    for (int s = 0; s < 64; s++) metric[s] = (s == 0) ? 0 : 1 << 20;
    foreach (pos_soft[k]) begin
      for (int s = 0; s < 64; s++) begin
        int best = 0;
        for (int x = 0; x < 2; x++) begin
          bit [5:0] sv = 6'(s);
          int pred = ((s & 31) << 1) | x;
          bit b_pos = sv[5] ^ sv[3] ^ sv[2] ^ sv[0] ^ x[0];
          bit b_pol = sv[5] ^ sv[4] ^ sv[3] ^ sv[2] ^ x[0];
          int cost = metric[pred] + (b_pos ? -pos_soft[k] : pos_soft[k]) +
                     (b_pol ? -pol_soft[k] : pol_soft[k]);
          if (x == 0 || cost < best) begin
            best = cost;
            word[s] = x[0];
          end
        end
        next_metric[s] = best;
      end
      metric = next_metric;
      choice.push_back(word);
    end
    bits = {};
    state = 0;
    for (int k = pos_soft.size() - 1; k >= 0; k--) begin
      bits.push_front(state[5]);
      state = ((state & 31) << 1) | int'(choice[k][state]);
    end
  endfunction

  function automatic logic [15:0] crc_ref(logic [15:0] start, logic [7:0] octet);
    logic [15:0] r = start;
    for (int i = 0; i < 8; i++) r = (r[0] ^ octet[i]) ? (r >> 1) ^ 16'h8408 : r >> 1;
    return r;
  endfunction

  // Roughly Gaussian integer noise, sum of four uniforms
  function automatic int noise(int spread);
    int sum = 0;
    if (spread == 0) return 0;
    for (int i = 0; i < 4; i++) sum += $urandom_range(2 * spread, 0) - spread;
    return sum / 2;
  endfunction

  function automatic int clip_soft(int value);
    return value > SOFT_MAX ? SOFT_MAX : value < -SOFT_MAX ? -SOFT_MAX : value;
  endfunction

  // ==========================================================================
  // Viterbi
  // ==========================================================================
  bit vit_expect[$];
  bit vit_expect_last[$];
  int vit_seen;
  bit vit_cut = 1'b0;
  longint vit_last_in[$];
  int vit_last_len[$];
  bit vit_last_idle[$];
  int vit_short_worst = 0;
  int vit_long_worst = 0;
  bit vit_truth[$];
  bit vit_stat = 1'b0;
  int vit_ml_errors = 0;
  int vit_errors = 0;
  int vit_differ = 0;

  always @(posedge clk) begin
    if (rst_n && vit_out_valid) begin
      if (vit_expect.size() == 0) begin
        // Bits of a block that a clear cuts short have no reference
        if (!vit_cut) fail("Viterbi bit with none expected");
      end else begin
        bit want;
        bit want_last;
        bit truth;
        want = vit_expect.pop_front();
        want_last = vit_expect_last.pop_front();
        truth = vit_truth.pop_front();
        vit_ml_errors += (want != truth);
        vit_errors += (vit_out_bit != truth);
        vit_differ += (vit_out_bit != want);
        checks++;
        if (vit_out_last && vit_last_in.size() != 0) begin
          int latency;
          int length;
          bit idle;
          latency = int'(cycle - vit_last_in.pop_front());
          length = vit_last_len.pop_front();
          idle = vit_last_idle.pop_front();
          // A block started on an idle decoder, like the PHR, has its own bound
          if (idle && length <= NVU_VIT_SPAN) begin
            if (latency > 2 * length + VIT_SHORT_LAT) fail($sformatf(
                "Viterbi latency %0d for a block of %0d symbols", latency, length));
            if (latency - 2 * length > vit_short_worst) vit_short_worst = latency - 2 * length;
          end
          if (latency > VIT_LONG_LAT) fail($sformatf("Viterbi latency %0d", latency));
          if (latency > vit_long_worst) vit_long_worst = latency;
        end
        if (want_last != vit_out_last || (!vit_stat && want != vit_out_bit))
          fail($sformatf("Viterbi bit %0d: expected %0d last %0d, seen %0d last %0d", vit_seen,
                         want, want_last, vit_out_bit, vit_out_last));
        vit_seen++;
      end
    end
  end

  // One coded block, returns the channel sign errors it carries
  // A block cut short after stop_after symbols is expected to be dropped by a clear
  task automatic vit_block(int data_bits, int amplitude, int spread, int erase_pct,
                           int gap, output int sign_errors, input int stop_after = 0);
    bit data[$];
    bit pos[$];
    bit pol[$];
    bit decoded[$];
    int pos_soft[$];
    int pol_soft[$];
    sign_errors = 0;
    for (int i = 0; i < data_bits; i++) data.push_back($urandom_range(1, 0));
    for (int i = 0; i < NVU_CONV_TAIL; i++) data.push_back(1'b0);
    conv_encode_ref(data, pos, pol);
    foreach (pos[k]) begin
      int a;
      int b;
      a = clip_soft((pos[k] ? amplitude : -amplitude) + noise(spread));
      b = clip_soft((pol[k] ? amplitude : -amplitude) + noise(spread));
      if ($urandom_range(99, 0) < erase_pct) a = 0;
      if ($urandom_range(99, 0) < erase_pct) b = 0;
      sign_errors += ((a > 0) != pos[k]) + ((b > 0) != pol[k]);
      pos_soft.push_back(a);
      pol_soft.push_back(b);
    end
    viterbi_ref(pos_soft, pol_soft, decoded);
    checks++;
    if (sign_errors == 0 && decoded != data) fail("reference Viterbi misses an error-free block");
    if (stop_after == 0) begin
      foreach (decoded[k]) begin
        vit_expect.push_back(decoded[k]);
        vit_expect_last.push_back(k == decoded.size() - 1);
        vit_truth.push_back(data[k]);
      end
    end
    if (stop_after == 0) vit_last_idle.push_back(!vit_busy);
    foreach (pos_soft[k]) begin
      if (stop_after != 0 && k == stop_after) break;
      vit_in_valid <= 1'b1;
      vit_in_first <= (k == 0);
      vit_in_last  <= (k == pos_soft.size() - 1);
      if (k == pos_soft.size() - 1 && stop_after == 0) begin
        vit_last_in.push_back(cycle + 1);
        vit_last_len.push_back(pos_soft.size());
      end
      vit_in_pos   <= 4'(pos_soft[k]);
      vit_in_pol   <= 4'(pol_soft[k]);
      @(posedge clk);
      vit_in_valid <= 1'b0;
      repeat (gap - 1) @(posedge clk);
    end
  endtask

  task automatic vit_drain();
    int waited = 0;
    while ((vit_busy || vit_expect.size() != 0) && waited < DRAIN_CYC) begin
      @(posedge clk);
      waited++;
    end
    check_eq("Viterbi bits still expected after the drain", 0, vit_expect.size());
  endtask

  task automatic t_vit(int amplitude, int spread, int erase_pct);
    int errors;
    int total = 0;
    int lengths[$] = '{32, 1, 300, 32, 2000, 43, 88, 89, 137, 500};
    foreach (lengths[i]) begin
      vit_block(lengths[i], amplitude, spread, erase_pct, i == 4 ? 8 : 2, errors);
      total += errors;
    end
    for (int i = 0; i < 20; i++) begin
      vit_block($urandom_range(600, 1), amplitude, spread, erase_pct, 2, errors);
      total += errors;
    end
    vit_drain();
    for (int i = 0; i < 4; i++) begin
      vit_block(i == 0 ? 32 : $urandom_range(82, 1), amplitude, spread, erase_pct, 8, errors);
      total += errors;
      vit_block($urandom_range(300, 100), amplitude, spread, erase_pct, 2, errors);
      total += errors;
      vit_drain();
    end
    $display("Viterbi: %0d bits checked, %0d channel sign errors", vit_seen, total);
    $display("Viterbi: %0d bit errors, %0d for the full-block reference, %0d bits differ",
             vit_errors, vit_ml_errors, vit_differ);
    $display("Viterbi: last-bit latency at most 2n + %0d from idle, %0d for any block",
             vit_short_worst, vit_long_worst);
    // Under heavy noise the trace-back depth may lose a little against the full block
    if (vit_stat) begin
      checks++;
      if (vit_errors > vit_ml_errors + vit_ml_errors / VIT_LOSS_DIV + VIT_LOSS_BITS)
        fail($sformatf("Viterbi bit errors %0d against %0d for the reference", vit_errors,
                       vit_ml_errors));
    end else begin
      check_eq("Viterbi bit errors against the reference", vit_ml_errors, vit_errors);
    end
  endtask

  // ==========================================================================
  // RS
  // ==========================================================================
  class rs_block_t;
    int data[$];
    int received[$];
    int errors;
  endclass

  rs_block_t rs_expect[$];
  longint rs_end_cycle[$];
  int rs_latency_worst = 0;
  int rs_latency_best = 1000;
  int rs_out_index = 0;
  int rs_out_data[$];
  int rs_blocks_done = 0;
  int rs_failed_blocks = 0;

  function automatic int distance(int a[$], int b[$]);
    int count = 0;
    foreach (a[i]) count += (a[i] != b[i]);
    return count;
  endfunction

  function automatic void rs_block_check(rs_block_t block, bit failed, int nerr);
    int k = block.data.size();
    int parity[8];
    int candidate[$];
    int received_data[$];
    received_data = block.received[0:k-1];
    checks++;
    if (block.errors <= NVU_RS_T) begin
      if (failed) fail($sformatf("RS block %0d: %0d errors flagged uncorrectable", rs_blocks_done,
                                 block.errors));
      check_eq($sformatf("RS block %0d corrected count", rs_blocks_done), block.errors, nerr);
      if (rs_out_data != block.data) fail($sformatf("RS block %0d: data not restored", rs_blocks_done));
    end else if (failed) begin
      rs_failed_blocks++;
      check_eq("RS corrected count of a failed block", 0, nerr);
      if (rs_out_data != received_data)
        fail($sformatf("RS block %0d: failed block not passed through", rs_blocks_done));
    end else begin
      // A decode beyond the limit must still land on a codeword within four symbols
      rs_encode_ref(rs_out_data, parity);
      candidate = rs_out_data;
      foreach (parity[j]) candidate.push_back(parity[j]);
      check_eq($sformatf("RS block %0d miscorrection distance", rs_blocks_done), nerr,
               distance(candidate, block.received));
      if (nerr > NVU_RS_T) fail("RS corrected count above four");
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && rs_out_valid) begin
      if (rs_out_data.size() == 0 && rs_end_cycle.size() != 0) begin
        int latency;
        latency = int'(cycle - rs_end_cycle.pop_front());
        if (latency > rs_latency_worst) rs_latency_worst = latency;
        if (latency < rs_latency_best) rs_latency_best = latency;
        if (latency > RS_LAT) fail($sformatf("RS output %0d cycles after the block", latency));
      end
      rs_out_data.push_back(rs_out_sym);
      if (rs_out_last) begin
        if (rs_expect.size() == 0) begin
          fail("RS block with none expected");
        end else begin
          rs_block_t block;
          block = rs_expect.pop_front();
          check_eq("RS symbols per block", block.data.size(), rs_out_data.size());
          if (rs_out_data.size() == block.data.size()) rs_block_check(block, rs_out_fail, rs_out_nerr);
        end
        rs_out_data = {};
        rs_blocks_done++;
      end else if (rs_out_fail || rs_out_nerr != 0) begin
        fail("RS status outside the last symbol");
      end
    end
  end

  task automatic rs_block(int k, int errors, int gap, int stop_after = 0);
    rs_block_t block = new;
    int parity[8];
    int positions[$];
    for (int i = 0; i < k; i++) block.data.push_back($urandom_range(63, 0));
    rs_encode_ref(block.data, parity);
    block.received = block.data;
    foreach (parity[j]) block.received.push_back(parity[j]);
    while (positions.size() < errors) begin
      int p;
      p = $urandom_range(k + 7, 0);
      if (!(p inside {positions})) positions.push_back(p);
    end
    foreach (positions[i]) block.received[positions[i]] ^= $urandom_range(63, 1);
    block.errors = errors;
    if (stop_after == 0) rs_expect.push_back(block);
    foreach (block.received[i]) begin
      if (stop_after != 0 && i == stop_after) break;
      rs_in_valid <= 1'b1;
      rs_in_first <= (i == 0);
      rs_in_k     <= 6'(k);
      rs_in_sym   <= 6'(block.received[i]);
      if (i == block.received.size() - 1 && stop_after == 0) rs_end_cycle.push_back(cycle + 1);
      @(posedge clk);
      rs_in_valid <= 1'b0;
      repeat (gap - 1) @(posedge clk);
    end
  endtask

  task automatic rs_drain();
    int waited = 0;
    while ((rs_busy || rs_expect.size() != 0) && waited < DRAIN_CYC) begin
      @(posedge clk);
      waited++;
    end
    check_eq("RS blocks still expected after the drain", 0, rs_expect.size());
  endtask

  // Payloads of full blocks and one shortened last block, which is followed by idle time
  task automatic t_rs(int max_errors);
    int blocks;
    int gap;
    for (int frame = 0; frame < 60; frame++) begin
      blocks = $urandom_range(8, 1);
      gap = ($urandom_range(3, 0) == 0) ? 12 : 2;
      for (int b = 1; b < blocks; b++) rs_block(55, $urandom_range(max_errors, 0), gap);
      rs_block((frame % 5 == 0) ? 1 : $urandom_range(55, 1), $urandom_range(max_errors, 0), gap);
      repeat (RS_SHORT_IDLE) @(posedge clk);
    end
    rs_drain();
    $display("RS: %0d blocks checked, %0d flagged uncorrectable", rs_blocks_done, rs_failed_blocks);
    $display("RS: first output %0d to %0d cycles after the last symbol", rs_latency_best,
             rs_latency_worst);
  endtask

  // ==========================================================================
  // CRC
  // ==========================================================================
  // Inputs change 1 ns after the edge, so the result of the octet is readable on return
  task automatic crc_feed(logic [7:0] octet, bit first);
    crc_init  = first;
    crc_valid = 1'b1;
    crc_octet = octet;
    @(posedge clk);
    #1;
  endtask

  task automatic crc_idle();
    crc_init  = 1'b0;
    crc_valid = 1'b0;
    @(posedge clk);
    #1;
  endtask

  task automatic t_crc();
    string check_string = "123456789";
    logic [15:0] expected;
    int length;
    foreach (check_string[i]) crc_feed(check_string[i], i == 0);
    crc_idle();
    check_eq("CRC of 123456789", 16'h2189, crc_value);
    check_eq("CRC of 123456789 held", 0, crc_zero);
    for (int round = 0; round < 200; round++) begin
      length = $urandom_range(1023, 0);
      expected = '0;
      for (int i = 0; i < length; i++) begin
        logic [7:0] octet;
        octet = 8'($urandom);
        expected = crc_ref(expected, octet);
        crc_feed(octet, i == 0);
        if ($urandom_range(1, 0)) crc_idle();
      end
      crc_idle();
      if (length > 0) check_eq("CRC of a random message", expected, crc_value);
      crc_feed(expected[7:0], length == 0);
      crc_feed(expected[15:8], 1'b0);
      crc_idle();
      check_eq("CRC over a message and its CRC is zero", 1, crc_zero);
    end
    $display("CRC: %0d checks", checks);
  endtask

  // ==========================================================================
  // Clear in mid-block
  // ==========================================================================
  task automatic t_clear();
    int errors;
    for (int round = 0; round < 6; round++) begin
      vit_block(400, 5, 0, 0, 2, errors);
      rs_block(55, 3, 2);
      vit_cut = 1'b1;
      vit_block(300, 5, 0, 0, 2, errors, $urandom_range(299, 1));
      rs_block(55, 2, 2, $urandom_range(62, 1));
      repeat ($urandom_range(200, 0)) @(posedge clk);

      // Odd rounds reset the units asynchronously instead, between two edges. The
      // references are dropped 1 ns after an edge, when the monitors have sampled.
      if (round % 2 == 0) begin
        dem_clear <= 1'b1;
        @(posedge clk);
        dem_clear <= 1'b0;
        @(posedge clk);
        #1;
        checks++;
        if (vit_out_valid || rs_out_valid) fail("output after dem_clear");
      end else begin
        #(CLK_NS / 3.0);
        rst_n = 1'b0;
        @(posedge clk);
        #(CLK_NS / 3.0);
        checks++;
        if (vit_out_valid || rs_out_valid || vit_busy || rs_busy) fail("activity in reset");
      end
      vit_cut = 1'b0;
      vit_expect.delete();
      vit_expect_last.delete();
      vit_truth.delete();
      vit_last_in.delete();
      vit_last_len.delete();
      vit_last_idle.delete();
      rs_expect.delete();
      rs_end_cycle.delete();
      rs_out_data = {};
      rst_n = 1'b1;

      // Both units take a block from the first cycle after the clear or reset
      fork
        vit_block(100, 5, 2, 0, 2, errors);
        rs_block(20, 2, 2);
      join
      vit_drain();
      rs_drain();
    end
  endtask

  // ==========================================================================
  // Rake weights, written from the demodulator specification
  // ==========================================================================
  localparam int COEF[16][4] = '{
      '{0, 0, 256, 0},
      '{-6, 16, 254, -13},
      '{-12, 33, 248, -23},
      '{-18, 53, 240, -32},
      '{-24, 73, 228, -38},
      '{-30, 94, 214, -42},
      '{-35, 116, 197, -44},
      '{-39, 137, 179, -44},
      '{-42, 158, 158, -42},
      '{-44, 179, 137, -39},
      '{-44, 197, 116, -35},
      '{-42, 214, 94, -30},
      '{-38, 228, 73, -24},
      '{-32, 240, 53, -18},
      '{-23, 248, 33, -12},
      '{-13, 254, 16, -6}
  };

  typedef struct {
    longint due;
    bit [1:0] slips;
    int wi[3*FINGERS];
    int wq[3*FINGERS];
  } wgt_set_t;

  int tpl_i[TAPS];
  int tpl_q[TAPS];
  int scan_tap[FINGERS];
  int scan_shift;

  bit wgt_check = 1'b0;
  bit ref_have = 1'b0;
  int ref_disp = 0;
  bit [1:0] ref_slips = '0;
  longint ref_free = 0;
  bit ref_valid = 1'b0;
  wgt_set_t ref_now;
  wgt_set_t ref_pending[$];
  int renewals = 0;
  int count_only = 0;
  int saturated = 0;

  // Template port, one cycle after the address
  always @(posedge clk) tpl_data <= {24'(tpl_q[tpl_addr]), 24'(tpl_i[tpl_addr])};

  function automatic int tap_ref(int t, bit part_q);
    if (t < 0 || t >= TAPS) return 0;
    return part_q ? tpl_q[t] : tpl_i[t];
  endfunction

  // Four strongest taps by |I| + |Q|, the lower tap first on a tie, and one shift
  function automatic void scan_ref();
    bit used[TAPS];
    int largest = 0;
    foreach (used[t]) used[t] = 1'b0;
    for (int f = 0; f < FINGERS; f++) begin
      int best = -1;
      for (int t = 0; t < TAPS; t++) begin
        int mag = (tpl_i[t] < 0 ? -tpl_i[t] : tpl_i[t]) + (tpl_q[t] < 0 ? -tpl_q[t] : tpl_q[t]);
        int best_mag;
        if (best >= 0)
          best_mag = (tpl_i[best] < 0 ? -tpl_i[best] : tpl_i[best]) +
              (tpl_q[best] < 0 ? -tpl_q[best] : tpl_q[best]);
        if (!used[t] && (best < 0 || mag > best_mag)) best = t;
      end
      used[best] = 1'b1;
      scan_tap[f] = best;
      if ((tpl_i[best] < 0 ? -tpl_i[best] : tpl_i[best]) > largest)
        largest = tpl_i[best] < 0 ? -tpl_i[best] : tpl_i[best];
      if ((tpl_q[best] < 0 ? -tpl_q[best] : tpl_q[best]) > largest)
        largest = tpl_q[best] < 0 ? -tpl_q[best] : tpl_q[best];
    end
    scan_shift = 0;
    while (largest >= (1 << (7 + scan_shift))) scan_shift++;
  endfunction

  function automatic int weight_ref(int tap, int k, int j, int phase, bit part_q);
    longint v = 0;
    int u = tap - k + j;
    for (int i = 0; i < 4; i++) v += longint'(COEF[phase][i]) * tap_ref(u - 2 + i, part_q);
    v = v >>> (8 + scan_shift);
    if (v > 127 || v < -128) saturated++;
    return v > 127 ? 127 : v < -128 ? -128 : int'(v);
  endfunction

  function automatic int disp_ref();
    int d = int'($signed(word_res)) - int'($signed(res_tpl));
    return d > 255 ? 255 : d < -256 ? -256 : d;
  endfunction

  // Renewal timing, sets in force and their weights, cycle by cycle
  always @(posedge clk) begin
    if (wgt_check && rst_n) begin
      while (ref_pending.size() != 0 && ref_pending[0].due <= cycle) begin
        ref_now   = ref_pending.pop_front();
        ref_valid = 1'b1;
      end
      check_eq("sets valid", ref_valid, set_valid);
      if (ref_valid && set_valid) begin
        check_eq("slip count of the sets", ref_now.slips, set_slips);
        for (int slot = 0; slot < 3 * FINGERS; slot++) begin
          check_eq($sformatf("weight I, slot %0d", slot), ref_now.wi[slot],
                   int'($signed(set_wi[8*slot+:8])));
          check_eq($sformatf("weight Q, slot %0d", slot), ref_now.wq[slot],
                   int'($signed(set_wq[8*slot+:8])));
        end
      end

      if (wgt_flush || wgt_start) begin
        ref_pending.delete();
        ref_valid = 1'b0;
        ref_have  = 1'b0;
        ref_free  = 0;
      end else begin
        int  disp;
        bit  go;
        disp = disp_ref();
        go = wgt_enable && cycle >= ref_free && word_valid &&
            (!ref_have || disp - ref_disp >= 16 || disp - ref_disp <= -16 || word_slips != ref_slips);
        check_eq("renewal start", go, renew_start);
        if (go) begin
          wgt_set_t next;
          int sixteenths;
          int k;
          int phase;
          if (ref_have && word_slips != ref_slips && disp - ref_disp < 16 && disp - ref_disp > -16)
            count_only++;
          sixteenths = (disp + 4) >>> 3;
          k = sixteenths >>> 4;
          phase = sixteenths & 15;
          next.due = cycle + RENEW_LAT;
          next.slips = word_slips;
          for (int j = 0; j < 3; j++)
            for (int f = 0; f < FINGERS; f++) begin
              next.wi[j*FINGERS+f] = weight_ref(scan_tap[f], k, j - 1, phase, 1'b0);
              next.wq[j*FINGERS+f] = weight_ref(scan_tap[f], k, j - 1, phase, 1'b1);
            end
          ref_pending.push_back(next);
          ref_free  = next.due;
          ref_have  = 1'b1;
          ref_disp  = disp;
          ref_slips = word_slips;
          renewals++;
        end
      end
    end
  end

  task automatic make_template(int round);
    int top = $urandom_range(17, 6);
    int centre = $urandom_range(TAPS - 1, 0);
    foreach (tpl_i[t]) begin
      int reach = (t > centre ? t - centre : centre - t) < 3 ? top : top - 4;
      tpl_i[t] = $urandom_range((1 << reach) - 1, 0) - (1 << (reach - 1));
      tpl_q[t] = $urandom_range((1 << reach) - 1, 0) - (1 << (reach - 1));
      if ($urandom_range(7, 0) == 0) tpl_i[t] = 0;
    end
    // Ties and the largest parts of the range
    if (round % 4 == 1) begin
      tpl_i[centre] = (1 << (top - 1)) - 1;
      tpl_q[centre] = -(1 << (top - 1));
      tpl_i[(centre + 5) % TAPS] = tpl_q[centre];
      tpl_q[(centre + 5) % TAPS] = tpl_i[centre];
    end
  endtask

  task automatic t_renew();
    int res;
    int drift;
    int since_slip;
    bit [1:0] slips;
    for (int round = 0; round < 48; round++) begin
      make_template(round);
      scan_ref();
      wgt_check  = 1'b1;
      wgt_start <= 1'b1;
      @(posedge clk);
      wgt_start <= 1'b0;
      while (!finger_done) @(posedge clk);
      for (int f = 0; f < FINGERS; f++) begin
        check_eq($sformatf("finger %0d tap", f), scan_tap[f], finger_tap[5*f+:5]);
        check_eq($sformatf("finger %0d scan weight I", f), tpl_i[scan_tap[f]] >>> scan_shift,
                 int'($signed(finger_wi[8*f+:8])));
        check_eq($sformatf("finger %0d scan weight Q", f), tpl_q[scan_tap[f]] >>> scan_shift,
                 int'($signed(finger_wq[8*f+:8])));
      end
      check_eq("scan shift", scan_shift, finger_shift);

      // Residual that drifts, slips at half a sample from the template, and steps
      res_tpl <= 16'($urandom_range(400, 0) - 200);
      repeat ($urandom_range(5, 1)) @(posedge clk);
      res = int'($signed(res_tpl)) + $urandom_range(120, 0) - 60;
      drift = $urandom_range(6, 0) - 3;
      slips = 2'($urandom_range(3, 0));
      since_slip = 0;
      wgt_enable <= 1'b1;
      for (int n = 0; n < 4000; n++) begin
        if ($urandom_range(3, 0) == 0) res += drift + $urandom_range(2, 0) - 1;
        since_slip++;
        if (since_slip >= 256 && res - int'($signed(res_tpl)) > 72) begin
          res -= 128;
          slips += 2'd1;
          since_slip = 0;
        end else if (since_slip >= 256 && res - int'($signed(res_tpl)) < -72) begin
          res += 128;
          slips -= 2'd1;
          since_slip = 0;
        end
        // A slip count that moves without its residual step, and words beyond the limit
        if (round % 6 == 5 && n % 700 == 350) slips += 2'd1;
        if (round % 6 == 3 && n % 900 == 450) res += 400;
        if (round % 6 == 3 && n % 900 == 460) res -= 400;
        word_valid <= ($urandom_range(19, 0) != 0);
        word_res   <= 16'(res);
        word_slips <= slips;
        if (round % 3 == 2 && n == 1500 + round * 7) break;
        @(posedge clk);
      end

      // End of the frame, in mid-renewal on some rounds
      wgt_enable <= 1'b0;
      wgt_flush  <= 1'b1;
      @(posedge clk);
      wgt_flush <= 1'b0;
      repeat ($urandom_range(3, 1)) @(posedge clk);
      checks++;
      if (set_valid || renew_busy) fail("sets or renewal left after the flush");
    end
    wgt_check = 1'b0;
    if (renewals < 500) fail($sformatf("only %0d renewals", renewals));
    if (count_only == 0) fail("no renewal on a slip count alone");
    if (saturated == 0) fail("no saturated weight");
    $display("Rake weights: %0d renewals, %0d on a slip count alone, %0d saturated weights, %0d checks",
             renewals, count_only, saturated, checks);
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "missing";
    if (!$value$plusargs("seedname=%s", seed_name)) seed_name = "none";
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    case (test_name)
      "vit_clean": t_vit(5, 0, 0);
      "vit_noisy": t_vit(3, 3, 5);
      "vit_heavy": begin
        vit_stat = 1'b1;
        t_vit(3, 4, 8);
      end
      "rs_limit":  t_rs(4);
      "rs_beyond": t_rs(8);
      "crc":       t_crc();
      "clear":     t_clear();
      "renew":     t_renew();
      default:     fail("unknown test name");
    endcase

    repeat (10) @(posedge clk);
    if (checks == 0) fail("no checks made");
    if (failures == 0) $display("TEST PASSED: %s, %0d checks", test_name, checks);
    else $display("TEST FAILED: %s, %0d of %0d checks failed", test_name, failures, checks);
    $finish;
  end

endmodule
