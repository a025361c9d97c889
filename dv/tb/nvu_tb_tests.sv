// ============================================================================
// nvu_tb_tests.sv : control, register and TX tests for nvu_tb_top
// ============================================================================
// Included inside nvu_tb_top. The tests are methods of one class, because
// module tasks are inlined at every call site by the simulator, and the bench
// would otherwise compile into one very large coroutine.

// ============================================================================
// Types
// ============================================================================
typedef enum int {
  ACC_RO,
  ACC_RW,
  ACC_WO,
  ACC_W1C,
  ACC_CMD
} access_t;

typedef struct {
  logic [15:0] offset;
  string       name;
  access_t     access;
  logic [31:0] reset;
  logic [31:0] mask;     // RW bits, or meaningful bits for W1C
  bit          shadow;
  bit          table_reg;
  bit          exact;     // read value follows from the writes alone
} reg_info_t;

typedef struct {
  bit          prf;        // 1 for 124.8 MHz
  bit          code_len;   // 1 for 127
  bit          sfd_len;    // 1 for 16
  int          psr;
  logic [1:0]  sts;
  bit          payload;
  bit          rate;
  int          tx_len;
  logic [15:0] ant_tx;
  logic [15:0] ant_rx;
  logic [31:0] code[NVU_CODE_WORDS];
  logic [31:0] sfd_table;
  logic [31:0] sts_frame;
  logic [31:0] key[4];
  logic [31:0] iv[4];
} frame_cfg_t;

typedef struct {
  longint      ctrl_cycle;
  longint      first_cycle;   // cycle of the first preamble sample
  longint      last_cycle;    // cycle of the last frame sample
  logic [39:0] rmarker;
  logic [39:0] tx_ts;
  bit          late;
} tx_result_t;

typedef struct {
  longint      ctrl_cycle;
  logic [39:0] dx;
  bit          late;
} rx_start_t;

`include "example_codes.svh"

// ============================================================================
// Access server
// ============================================================================
bit          req_pending = 1'b0;
bit          req_write;
logic [15:0] req_addr;
logic [31:0] req_wdata;
logic [ 3:0] req_strb;
logic [31:0] req_rdata;
logic        req_err;

class nvu_tb_env;

  // ============================================================================
  // Register map model
  // ============================================================================
  reg_info_t   reg_map[$];
  logic [31:0] model_value[int];      // RW registers as read back (shadow set)
  logic [31:0] model_commit[int];     // committed set
  bit          model_dirty;
  bit          map_ready = 1'b0;

  function automatic void add_reg(logic [15:0] offset, string name, access_t access,
                                  logic [31:0] reset, logic [31:0] mask, bit shadow = 0,
                                  bit table_reg = 0, bit exact = 1);
    reg_info_t info;
    info.offset    = offset;
    info.name      = name;
    info.access    = access;
    info.reset     = reset;
    info.mask      = mask;
    info.shadow    = shadow;
    info.table_reg = table_reg;
    info.exact     = exact;
    reg_map.push_back(info);
  endfunction

  function automatic void build_map();
    if (map_ready) return;
    map_ready = 1'b1;

    // control and status
    add_reg(NVU_REG_ID, "ID", ACC_RO, NVU_ID_VALUE, 0);
    add_reg(NVU_REG_VERSION, "VERSION", ACC_RO, NVU_VERSION_VALUE, 0);
    add_reg(NVU_REG_CTRL, "CTRL", ACC_CMD, 0, 32'h1F);
    add_reg(NVU_REG_HOLD, "HOLD", ACC_RW, 0, 32'h1);
    add_reg(NVU_REG_STATUS, "STATUS", ACC_RO, 0, 32'hFF, 0, 0, 0);
    add_reg(NVU_REG_IRQ_PEND, "IRQ_PEND", ACC_W1C, 0, 32'h3FFFF, 0, 0, 0);
    add_reg(NVU_REG_IRQ_EN, "IRQ_EN", ACC_RW, 0, 32'h3FFFF);
    add_reg(NVU_REG_ERR, "ERR", ACC_W1C, 0, 32'h7F, 0, 0, 0);
    add_reg(NVU_REG_SYS_TIME_LO, "SYS_TIME_LO", ACC_RO, 0, 0, 0, 0, 0);
    add_reg(NVU_REG_SYS_TIME_HI, "SYS_TIME_HI", ACC_RO, 0, 32'hFF, 0, 0, 0);

    // shadowed configuration
    add_reg(NVU_REG_MODE, "MODE", ACC_RW, 0, 32'h1FF, 1);
    add_reg(NVU_REG_PSR, "PSR", ACC_RW, 64, 32'h1FFF, 1);
    add_reg(NVU_REG_DX_TIME_LO, "DX_TIME_LO", ACC_RW, 0, 32'hFFFF_FF80, 1);
    add_reg(NVU_REG_DX_TIME_HI, "DX_TIME_HI", ACC_RW, 0, 32'hFF, 1);
    add_reg(NVU_REG_ANT_DLY, "ANT_DLY", ACC_RW, 0, 32'hFFFF_FFFF, 1);
    add_reg(NVU_REG_PTO, "PTO", ACC_RW, 0, 32'hFFFF_FFFF, 1);
    add_reg(NVU_REG_SFDTO, "SFDTO", ACC_RW, 0, 32'hFFFF_FFFF, 1);
    add_reg(NVU_REG_FTO, "FTO", ACC_RW, 0, 32'hFFFF_FFFF, 1);
    add_reg(NVU_REG_NCO_INIT, "NCO_INIT", ACC_RW, 0, 32'h00FF_FFFF, 1);
    add_reg(NVU_REG_AGC_CFG, "AGC_CFG", ACC_RW, 32'h1857_1000, 32'h7F7F_1F01, 1);
    add_reg(NVU_REG_DC_CFG, "DC_CFG", ACC_RW, 32'h8, 32'hF, 1);
    add_reg(NVU_REG_ACQ_CFG, "ACQ_CFG", ACC_RW, 32'h4008, 32'hFF1F, 1);
    add_reg(NVU_REG_CIR_CFG, "CIR_CFG", ACC_RW, 32'h20, 32'hF1FF, 1);
    add_reg(NVU_REG_FP_CFG, "FP_CFG", ACC_RW, 32'h4030, 32'hFFFF, 1);
    add_reg(NVU_REG_STS_CFG, "STS_CFG", ACC_RW, 32'h00A0_20F0, 32'h00FF_FFFF, 1);
    add_reg(NVU_REG_STS_FRAME, "STS_FRAME", ACC_RW, 0, 32'hFFFF_FFFF, 1);
    add_reg(NVU_REG_TX_LEN, "TX_LEN", ACC_RW, 0, 32'h3FF, 1);
    // CFO_CFG and SFD_CFG fields are not yet defined, so only bits that were
    // written may read back as one.
    add_reg(NVU_REG_CFO_CFG, "CFO_CFG", ACC_RW, 0, 32'hFFFF_FFFF, 1, 0, 0);
    add_reg(NVU_REG_SFD_CFG, "SFD_CFG", ACC_RW, 0, 32'hFFFF_FFFF, 1, 0, 0);
    add_reg(NVU_REG_DET_CFG, "DET_CFG", ACC_RW, 0, 32'hFFFF, 1);

    // idle-only tables
    for (int i = 0; i < 4; i++) begin
      add_reg(NVU_REG_STS_KEY0 + 16'(4 * i), $sformatf("STS_KEY%0d", i), ACC_WO, 0, 32'hFFFF_FFFF,
              0, 1);
      add_reg(NVU_REG_STS_IV0 + 16'(4 * i), $sformatf("STS_IV%0d", i), ACC_WO, 0, 32'hFFFF_FFFF,
              0, 1);
    end
    for (int i = 0; i < NVU_CODE_WORDS; i++)
      add_reg(NVU_REG_CODE0 + 16'(4 * i), $sformatf("CODE%0d", i), ACC_RW, 0, 32'hFFFF_FFFF, 0, 1);
    add_reg(NVU_REG_SFD_TABLE, "SFD_TABLE", ACC_RW, 0, 32'hFFFF_FFFF, 0, 1);

    // results
    for (logic [15:0] a = NVU_REG_RES_FRAME; a <= NVU_REG_DET_STAT; a += 4)
      add_reg(a, $sformatf("RES_%03h", a), ACC_RO, 0, 0, 0, 0, 0);
  endfunction

  function automatic int find_reg(logic [15:0] addr);
    foreach (reg_map[i]) if (reg_map[i].offset == addr) return i;
    return -1;
  endfunction

  function automatic bit in_tx_buf(logic [15:0] addr);
    return addr >= NVU_WIN_TX_BUF && addr < NVU_WIN_TX_BUF + NVU_WIN_BUF_BYTES;
  endfunction

  function automatic bit in_rx_buf(logic [15:0] addr);
    return addr >= NVU_WIN_RX_BUF && addr < NVU_WIN_RX_BUF + NVU_WIN_BUF_BYTES;
  endfunction

  function automatic bit in_cir(logic [15:0] addr);
    return addr >= NVU_WIN_CIR0 && addr < NVU_WIN_CIR1 + NVU_WIN_CIR_BYTES;
  endfunction

  function automatic bit is_mapped(logic [15:0] addr);
    if (addr[1:0] != 2'b00) return 0;
    return find_reg(addr) >= 0 || in_tx_buf(addr) || in_rx_buf(addr) || in_cir(addr);
  endfunction

  // PSLVERR rules of the APB slave
  function automatic bit expect_err(bit write, logic [15:0] addr, logic [31:0] data, logic [3:0] strb);
    int index;
    if (!is_mapped(addr)) return 1;
    if (!write) return 0;
    if (strb != 4'hF) return 1;
    if (in_rx_buf(addr) || in_cir(addr)) return 1;
    if (in_tx_buf(addr)) return 0;
    index = find_reg(addr);
    if (reg_map[index].access == ACC_RO) return 1;
    if (addr == NVU_REG_PSR && (data[12:0] < NVU_PSR_MIN || data[12:0] > NVU_PSR_MAX)) return 1;
    if (addr == NVU_REG_ACQ_CFG && (data[4:0] < NVU_M_MIN || data[4:0] > NVU_M_MAX)) return 1;
    if (addr == NVU_REG_CTRL && data[NVU_CTRL_TX_START] && data[NVU_CTRL_RX_START]) return 1;
    return 0;
  endfunction

  function automatic void model_reset();
    build_map();
    model_value.delete();
    model_commit.delete();
    foreach (reg_map[i]) begin
      if (reg_map[i].access == ACC_RW) begin
        model_value[reg_map[i].offset] = reg_map[i].reset;
        if (reg_map[i].shadow) model_commit[reg_map[i].offset] = reg_map[i].reset;
      end
    end
    model_dirty = 1'b0;
  endfunction

  function automatic void model_commit_now();
    foreach (reg_map[i]) if (reg_map[i].shadow) model_commit[reg_map[i].offset] = model_value[reg_map[i].offset];
    model_dirty = 1'b0;
  endfunction

  // ============================================================================
  // Register access
  // ============================================================================
  bit          model_busy = 1'b0;     // block known to be busy
  logic [31:0] txbuf_model[int];
  longint      last_access_cycle;
  bit          check_waits = 1'b1;

  function automatic void log_access(bit write, logic [15:0] addr, logic [31:0] data,
                                     logic [3:0] strb, logic err);
    dump($sformatf("apb %0d %s %04h %08h %h %0d %0d %0d", host.done_cycle, write ? "wr" : "rd", addr,
                   data, strb, err, host.last_waits, model_busy));
  endfunction

  // Every test access goes through one server process, so the checking body
  // below is elaborated once rather than at every call site.
  task automatic reg_access(bit write, logic [15:0] addr, logic [31:0] wdata, logic [3:0] strb,
                            output logic [31:0] rdata, output logic err);
    req_write   = write;
    req_addr    = addr;
    req_wdata   = wdata;
    req_strb    = strb;
    req_pending = 1'b1;
    wait (!req_pending);
    rdata = req_rdata;
    err   = req_err;
  endtask


  task automatic reg_access_serve(bit write, logic [15:0] addr, logic [31:0] wdata, logic [3:0] strb,
                                  output logic [31:0] rdata, output logic err);
    bit expected;
    int index;
    expected = expect_err(write, addr, wdata, strb);
    if (write) host.apb_write(addr, wdata, strb, err);
    else host.apb_read(addr, rdata, err);
    last_access_cycle = sys_of_abs(host.done_cycle);
    log_access(write, addr, write ? wdata : rdata, strb, err);
    check_eq($sformatf("pslverr %s 0x%04h data 0x%08h strb %h", write ? "write" : "read", addr, wdata,
                       strb), expected, err);

    // wait states
    if (check_waits && !err) begin
      if (in_tx_buf(addr) || in_rx_buf(addr))
        check_eq($sformatf("wait states at 0x%04h", addr), 1, host.last_waits);
      else if (in_cir(addr))
        check_true($sformatf("wait states at 0x%04h", addr),
                   host.last_waits >= 1 && host.last_waits <= NVU_CIR_WAIT_MAX,
                   $sformatf("%0d", host.last_waits));
      else check_eq($sformatf("wait states at 0x%04h", addr), 0, host.last_waits);
    end
    if (err) return;

    // model update and read check
    if (in_tx_buf(addr)) begin
      if (write && !model_busy) txbuf_model[addr[9:2]] = wdata;
      if (!write && model_busy)
        check_eq($sformatf("TX buffer word %0d while busy", addr[9:2]), 0, rdata);
      else if (!write && txbuf_model.exists(addr[9:2]))
        check_eq($sformatf("TX buffer word %0d", addr[9:2]), txbuf_model[addr[9:2]], rdata);
      return;
    end
    if (in_rx_buf(addr) || in_cir(addr)) return;
    index = find_reg(addr);
    if (write) begin
      case (reg_map[index].access)
        ACC_RW: begin
          if (reg_map[index].table_reg) begin
            if (!model_busy) model_value[addr] = wdata & reg_map[index].mask;
          end else begin
            model_value[addr] = wdata & reg_map[index].mask;
            if (reg_map[index].shadow) model_dirty = 1'b1;
          end
        end
        ACC_CMD:
        if (wdata[NVU_CTRL_COMMIT]) model_commit_now();
        default: ;
      endcase
    end else begin
      case (reg_map[index].access)
        ACC_RW: begin
          if (reg_map[index].exact)
            check_eq($sformatf("read %s", reg_map[index].name), model_value[addr], rdata);
          else if (!reg_map[index].exact)
            check_eq($sformatf("read %s has unwritten bits", reg_map[index].name), 0,
                     rdata & ~model_value[addr]);
        end
        ACC_WO, ACC_CMD: check_eq($sformatf("read %s", reg_map[index].name), 0, rdata);
        ACC_RO:
        if (reg_map[index].exact)
          check_eq($sformatf("read %s", reg_map[index].name), reg_map[index].reset, rdata);
        default: ;
      endcase
      if (reg_map[index].access != ACC_RW && reg_map[index].access != ACC_WO &&
          reg_map[index].access != ACC_CMD && reg_map[index].mask != 0 &&
          addr != NVU_REG_SYS_TIME_LO)
        check_eq($sformatf("unlisted bits of %s", reg_map[index].name), 0,
                 rdata & ~reg_map[index].mask);
    end
  endtask

  task automatic wr(logic [15:0] addr, logic [31:0] data);
    logic [31:0] unused;
    logic        err;
    reg_access(1'b1, addr, data, 4'hF, unused, err);
  endtask

  task automatic rd(logic [15:0] addr, output logic [31:0] data);
    logic err;
    reg_access(1'b0, addr, '0, 4'h0, data, err);
  endtask

  task automatic rd_check(logic [15:0] addr);
    logic [31:0] unused;
    rd(addr, unused);
  endtask

  // ============================================================================
  // Reset
  // ============================================================================
  task automatic apply_reset(int cycles = 0);
    if (cycles == 0) cycles = $urandom_range(8, 2);
    #($urandom_range(7000, 500) * 1ps);
    rst_n = 1'b0;
    @(negedge clk);
    dump($sformatf("Z %0d", abs_cycle));
    repeat (cycles) @(posedge clk);
    #($urandom_range(7000, 500) * 1ps);
    rst_n = 1'b1;
    dump($sformatf("R %0d", abs_cycle));
    pulse_window     = 1'b0;
    rx_window        = 1'b0;
    abort_grace      = 1'b0;
    model_reset();
    model_busy       = 1'b0;
    txbuf_model.delete();
    wait (sys_cycle >= 0);
    @(posedge clk);
  endtask

  // ============================================================================
  // System time
  // ============================================================================
  bit          stale_time_noted = 1'b0;

  task automatic read_time(output logic [39:0] now, output longint at_cycle);
    logic [31:0] low;
    logic [31:0] high;
    rd(NVU_REG_SYS_TIME_LO, low);
    at_cycle = last_access_cycle;
    rd(NVU_REG_SYS_TIME_HI, high);
    now = {high[7:0], low};

    // The read may return the counter of its setup cycle or of its access
    // cycle, because the specification does not fix which. Schedules use the
    // cycle count since reset, which the TX timestamps confirm.
    check_true("SYS_TIME against cycles since reset",
               now == time_of(at_cycle) || now == time_of(at_cycle - 1),
               $sformatf("0x%010h for cycle %0d", now, at_cycle));
    if (now == time_of(at_cycle - 1) && !stale_time_noted) begin
      $display("note: SYS_TIME_LO returns the counter of the setup cycle");
      stale_time_noted = 1'b1;
    end
    check_eq("SYS_TIME bits [9:0]", 0, now[9:0]);
    now = time_of(at_cycle);
    dump($sformatf("S %0d %0d", at_cycle + longint'(epoch_base), now));
  endtask

  // ============================================================================
  // Frame configuration and timing model
  // ============================================================================

  function automatic int code_length(frame_cfg_t cfg);
    return cfg.code_len ? 127 : 31;
  endfunction

  function automatic int symbol_samples(frame_cfg_t cfg);
    return code_length(cfg) * (cfg.prf ? 2 : 4);
  endfunction

  function automatic int sfd_symbols(frame_cfg_t cfg);
    return cfg.sfd_len ? 16 : 8;
  endfunction

  function automatic longint shr_samples(frame_cfg_t cfg);
    return longint'(cfg.psr + sfd_symbols(cfg)) * symbol_samples(cfg);
  endfunction

  function automatic int sts_segments(frame_cfg_t cfg);
    return cfg.sts == 2'd3 ? 4 : int'(cfg.sts);
  endfunction

  function automatic longint sts_samples(frame_cfg_t cfg);
    return sts_segments(cfg) == 0 ? 0 : sts_segments(cfg) * (NVU_STS_GAP + NVU_STS_ACTIVE) + NVU_STS_GAP;
  endfunction

  function automatic longint payload_symbol_count(int len);
    int octets;
    int data_symbols;
    int blocks;
    octets       = len + 2;
    data_symbols = (8 * octets + 5) / 6;
    blocks       = (data_symbols + 54) / 55;
    return 6 * (data_symbols + 8 * blocks) + 6;
  endfunction

  // samples from the RMARKER to the end of the frame
  function automatic longint tail_samples(frame_cfg_t cfg);
    longint samples;
    samples = sts_samples(cfg);
    if (cfg.payload) samples += 38 * 64 + payload_symbol_count(cfg.tx_len) * (cfg.rate ? 16 : 64);
    return samples;
  endfunction

  function automatic int ternary_nonzero(logic [31:0] words[NVU_CODE_WORDS], int count);
    int total = 0;
    for (int i = 0; i < count; i++) begin
      logic [1:0] element;
      element = words[i/16][2*(i%16)+:2];
      if (element == 2'b01 || element == 2'b11) total++;
    end
    return total;
  endfunction

  function automatic longint expected_pulse_count(frame_cfg_t cfg);
    logic [31:0] sfd_words[NVU_CODE_WORDS];
    longint      count;
    int          code_nz;
    foreach (sfd_words[i]) sfd_words[i] = 0;
    sfd_words[0] = cfg.sfd_table;
    sfd_words[1] = 0;
    code_nz = ternary_nonzero(cfg.code, code_length(cfg));
    count = longint'(cfg.psr) * code_nz + longint'(code_nz) * ternary_nonzero(sfd_words, sfd_symbols(cfg));
    count += longint'(sts_segments(cfg)) * (NVU_STS_ACTIVE / (cfg.prf ? 4 : 8));
    if (cfg.payload)
      count += 38 * (cfg.prf ? 16 : 8) +
          payload_symbol_count(cfg.tx_len) * (cfg.prf ? (cfg.rate ? 4 : 16) : (cfg.rate ? 2 : 8));
    return count;
  endfunction

  function automatic logic [31:0] mode_word(frame_cfg_t cfg, bit rearm = 0, bit chain = 0);
    logic [31:0] mode;
    mode = 0;
    mode[NVU_MODE_PRF] = cfg.prf;
    mode[NVU_MODE_CODE_LEN] = cfg.code_len;
    mode[NVU_MODE_SFD_LEN] = cfg.sfd_len;
    mode[NVU_MODE_STS_LSB+:2] = cfg.sts;
    mode[NVU_MODE_RATE] = cfg.rate;
    mode[NVU_MODE_PAYLOAD] = cfg.payload;
    mode[NVU_MODE_REARM] = rearm;
    mode[NVU_MODE_CHAIN] = chain;
    return mode;
  endfunction

  // A is before B when (B - A) mod 2^40 lies in [1, 2^39 - 1]
  function automatic bit time_before(logic [39:0] a, logic [39:0] b);
    logic [39:0] diff;
    diff = b - a;
    return diff != 0 && diff < 40'h80_0000_0000;
  endfunction

  // late when the start is before the write plus the setup margin
  function automatic bit start_is_late(logic [39:0] start, logic [39:0] write_time, int setup_cycles);
    logic [39:0] diff;
    diff = start - write_time;
    return diff < 40'(setup_cycles * 1024) || diff > 40'h80_0000_0000;
  endfunction

  function automatic string ternary_string(int value);
    return value == 1 ? "+" : value == -1 ? "-" : "0";
  endfunction

  // random ternary code with at least one nonzero element
  function automatic void random_code(ref frame_cfg_t cfg);
    foreach (cfg.code[i]) cfg.code[i] = 0;
    for (int i = 0; i < code_length(cfg); i++) begin
      int pick;
      pick = $urandom_range(9, 0);
      cfg.code[i/16][2*(i%16)+:2] = pick < 4 ? 2'b01 : pick < 8 ? 2'b11 : pick < 9 ? 2'b00 : 2'b10;
    end
    cfg.code[0][1:0] = 2'b01;
    // bits past the last element are ignored, so fill them with noise
    for (int i = code_length(cfg); i < 128; i++) cfg.code[i/16][2*(i%16)+:2] = 2'($urandom);
  endfunction

  function automatic void random_sfd(ref frame_cfg_t cfg);
    cfg.sfd_table = $urandom;
    for (int j = 0; j < sfd_symbols(cfg); j++)
      if (cfg.sfd_table[2*j+:2] == 2'b10 && $urandom_range(1, 0)) cfg.sfd_table[2*j+:2] = 2'b11;
  endfunction


  function automatic frame_cfg_t default_cfg();
    frame_cfg_t cfg;
    cfg.prf       = 0;
    cfg.code_len  = 0;
    cfg.sfd_len   = 0;
    cfg.psr       = 32;
    cfg.sts       = 0;
    cfg.payload   = 0;
    cfg.rate      = 0;
    cfg.tx_len    = 0;
    cfg.ant_tx    = 0;
    cfg.ant_rx    = 0;
    foreach (cfg.code[i]) cfg.code[i] = 0;
    cfg.code[0]   = EXAMPLE_CODE31_0;
    cfg.code[1]   = EXAMPLE_CODE31_1;
    cfg.sfd_table = EXAMPLE_SFD8;
    cfg.sts_frame = 0;
    foreach (cfg.key[i]) cfg.key[i] = 0;
    foreach (cfg.iv[i]) cfg.iv[i] = 0;
    return cfg;
  endfunction

  // ============================================================================
  // Programming and frame records
  // ============================================================================
  int frame_id = 0;

  task automatic program_tables(frame_cfg_t cfg);
    for (int i = 0; i < NVU_CODE_WORDS; i++) wr(NVU_REG_CODE0 + 16'(4 * i), cfg.code[i]);
    wr(NVU_REG_SFD_TABLE, cfg.sfd_table);
    for (int i = 0; i < 4; i++) begin
      wr(NVU_REG_STS_KEY0 + 16'(4 * i), cfg.key[i]);
      wr(NVU_REG_STS_IV0 + 16'(4 * i), cfg.iv[i]);
    end
  endtask

  task automatic program_shadow(frame_cfg_t cfg, logic [39:0] dx_time = 0, bit rearm = 0);
    wr(NVU_REG_MODE, mode_word(cfg, rearm));
    wr(NVU_REG_PSR, cfg.psr);
    wr(NVU_REG_ANT_DLY, {cfg.ant_rx, cfg.ant_tx});
    wr(NVU_REG_TX_LEN, cfg.tx_len);
    wr(NVU_REG_STS_FRAME, cfg.sts_frame);
    wr(NVU_REG_DX_TIME_LO, dx_time[31:0]);
    wr(NVU_REG_DX_TIME_HI, {24'h0, dx_time[39:32]});
  endtask

  // committed set as a frame configuration, for the record
  function automatic frame_cfg_t committed_cfg(frame_cfg_t tables);
    frame_cfg_t  cfg;
    logic [31:0] mode;
    cfg       = tables;
    mode      = model_commit[NVU_REG_MODE];
    cfg.prf      = mode[NVU_MODE_PRF];
    cfg.code_len = mode[NVU_MODE_CODE_LEN];
    cfg.sfd_len  = mode[NVU_MODE_SFD_LEN];
    cfg.sts      = mode[NVU_MODE_STS_LSB+:2];
    cfg.rate     = mode[NVU_MODE_RATE];
    cfg.payload  = mode[NVU_MODE_PAYLOAD];
    cfg.psr      = model_commit[NVU_REG_PSR];
    cfg.ant_tx   = model_commit[NVU_REG_ANT_DLY][15:0];
    cfg.ant_rx   = model_commit[NVU_REG_ANT_DLY][31:16];
    cfg.tx_len   = model_commit[NVU_REG_TX_LEN];
    cfg.sts_frame = model_commit[NVU_REG_STS_FRAME];
    return cfg;
  endfunction

  function automatic logic [39:0] committed_dx();
    return {model_commit[NVU_REG_DX_TIME_HI][7:0], model_commit[NVU_REG_DX_TIME_LO]};
  endfunction

  function automatic void record_frame(int id, frame_cfg_t cfg, bit delayed, logic [39:0] dx,
                                       longint ctrl_cycle, bit late);
    string line;
    line = $sformatf("F %0d delayed %0d late %0d ctrl %0d dx %0d prf %0d code_len %0d sfd_len %0d",
                     id, delayed, late, ctrl_cycle + longint'(epoch_base), dx, cfg.prf, cfg.code_len,
                     cfg.sfd_len);
    line = {line, $sformatf(" psr %0d sts %0d payload %0d rate %0d tx_len %0d ant_tx %0d", cfg.psr,
                            cfg.sts, cfg.payload, cfg.rate, cfg.tx_len, cfg.ant_tx)};
    line = {line, " code"};
    for (int i = 0; i < NVU_CODE_WORDS; i++) line = {line, $sformatf(" %08h", cfg.code[i])};
    line = {line, $sformatf(" sfd %08h frame %08h key", cfg.sfd_table, cfg.sts_frame)};
    for (int i = 0; i < 4; i++) line = {line, $sformatf(" %08h", cfg.key[i])};
    line = {line, " iv"};
    for (int i = 0; i < 4; i++) line = {line, $sformatf(" %08h", cfg.iv[i])};
    dump(line);
    if (cfg.payload) begin
      line = $sformatf("B %0d", id);
      for (int i = 0; i < (cfg.tx_len + 3) / 4; i++)
        line = {line, $sformatf(" %08h", txbuf_model.exists(i) ? txbuf_model[i] : 32'h0)};
      dump(line);
    end
  endfunction

  // ============================================================================
  // Event helpers
  // ============================================================================
  task automatic clear_events();
    wr(NVU_REG_IRQ_PEND, 32'h3FFFF);
    wr(NVU_REG_ERR, 32'h3F);
  endtask

  task automatic wait_event(int bit_index, int max_cycles, output bit seen, output longint at_cycle);
    logic [31:0] pend;
    longint      start;
    start = sys_cycle;
    seen  = 1'b0;
    while (sys_cycle - start < max_cycles) begin
      rd(NVU_REG_IRQ_PEND, pend);
      if (pend[bit_index]) begin
        seen     = 1'b1;
        at_cycle = last_access_cycle;
        return;
      end
      repeat ($urandom_range(40, 0)) @(posedge clk);
    end
  endtask

  task automatic wait_idle(int max_cycles, output bit idle);
    logic [31:0] status;
    longint      start;
    start = sys_cycle;
    idle  = 1'b0;
    while (sys_cycle - start < max_cycles) begin
      rd(NVU_REG_STATUS, status);
      if (status[NVU_STATUS_PHASE_LSB+:4] == NVU_PH_IDLE && !status[NVU_STATUS_BUSY]) begin
        idle = 1'b1;
        return;
      end
    end
  endtask

  function automatic string phase_name(logic [3:0] phase);
    case (phase)
      NVU_PH_IDLE:     return "IDLE";
      NVU_PH_TX_WAIT:  return "TX_WAIT";
      NVU_PH_TX_SHR:   return "TX_SHR";
      NVU_PH_TX_STS:   return "TX_STS";
      NVU_PH_TX_DATA:  return "TX_DATA";
      NVU_PH_TX_END:   return "TX_END";
      NVU_PH_RX_WAIT:  return "RX_WAIT";
      NVU_PH_RX_HUNT:  return "RX_HUNT";
      NVU_PH_RX_TRACK: return "RX_TRACK";
      NVU_PH_RX_SFD:   return "RX_SFD";
      NVU_PH_RX_STS:   return "RX_STS";
      NVU_PH_RX_PHR:   return "RX_PHR";
      NVU_PH_RX_DATA:  return "RX_DATA";
      NVU_PH_RX_END:   return "RX_END";
      NVU_PH_ABORT:    return "ABORT";
      default:         return "REARM";
    endcase
  endfunction

  // ============================================================================
  // Transmit one frame and check it
  // ============================================================================

  int res_number = 0;
  int tx_pulses_before = 0;

  frame_cfg_t  tx_cfg;
  logic [39:0] tx_dx;

  // lead_samples is the distance from the CTRL write cycle to the first
  // preamble sample of a delayed frame. The write is placed eight cycles after
  // the time read by running the host without idle cycles.
  task automatic start_tx(frame_cfg_t tables, bit delayed, longint lead_samples,
                          output tx_result_t result, input bit commit = 1);
    logic [39:0] now;
    longint      read_cycle;
    logic [39:0] dx;
    logic [31:0] ctrl;
    logic [31:0] value;
    frame_cfg_t  cfg;
    logic [39:0] first_time;
    logic [39:0] ctrl_time;
    int          saved_idle;

    // schedule from the time just read, with the write back to back
    cfg = committed_cfg(tables);
    if (commit) begin
      logic [31:0] mode_shadow;
      cfg = tables;
      mode_shadow = model_value[NVU_REG_MODE];
      cfg.psr = model_value[NVU_REG_PSR];
      cfg.prf = mode_shadow[NVU_MODE_PRF];
      cfg.code_len = mode_shadow[NVU_MODE_CODE_LEN];
      cfg.sfd_len = mode_shadow[NVU_MODE_SFD_LEN];
      cfg.sts = mode_shadow[NVU_MODE_STS_LSB+:2];
      cfg.rate = mode_shadow[NVU_MODE_RATE];
      cfg.payload = mode_shadow[NVU_MODE_PAYLOAD];
      cfg.ant_tx = model_value[NVU_REG_ANT_DLY][15:0];
      cfg.tx_len = model_value[NVU_REG_TX_LEN];
      cfg.sts_frame = model_value[NVU_REG_STS_FRAME];
    end
    rd(NVU_REG_RES_FRAME, value);
    res_number    = value[15:0];
    saved_idle    = host.idle_max;
    host.idle_max = 0;
    read_time(now, read_cycle);
    if (delayed) begin
      dx = now + 40'(8 * 1024) + 40'((lead_samples + shr_samples(cfg)) * 128);
      wr(NVU_REG_DX_TIME_LO, dx[31:0]);
      wr(NVU_REG_DX_TIME_HI, {24'h0, dx[39:32]});
      if (!commit) dx = committed_dx();
    end
    ctrl = 0;
    ctrl[NVU_CTRL_TX_START] = 1'b1;
    ctrl[NVU_CTRL_DELAYED] = delayed;
    ctrl[NVU_CTRL_COMMIT] = commit;
    pulse_window = 1'b1;
    tx_pulses_before = pulse_count;
    tx_en_rise = -1;
    tx_en_fall = -1;
    wr(NVU_REG_CTRL, ctrl);
    host.idle_max = saved_idle;
    result.ctrl_cycle = last_access_cycle;
    if (delayed && commit)
      check_eq("bench timing, CTRL write two transfers after the time read", read_cycle + 8,
               result.ctrl_cycle);
    ctrl_time = time_of(result.ctrl_cycle);
    cfg = committed_cfg(tables);
    if (delayed) dx = committed_dx();

    // timing model
    if (delayed) begin
      result.rmarker = dx;
      first_time     = dx - 40'(shr_samples(cfg) * 128);
      result.late    = start_is_late(first_time, ctrl_time, NVU_TX_SETUP_CYC);
    end else begin
      first_time     = time_of(result.ctrl_cycle + NVU_TX_IMM_CYC);
      result.rmarker = first_time + 40'(shr_samples(cfg) * 128);
      result.late    = 1'b0;
    end
    result.tx_ts       = result.rmarker + 40'(cfg.ant_tx);
    result.first_cycle = longint'(first_time >> 10);
    result.last_cycle  = longint'((first_time + 40'((shr_samples(cfg) + tail_samples(cfg) - 1) * 128)) >> 10);
    frame_id++;
    record_frame(frame_id, cfg, delayed, dx, result.ctrl_cycle, result.late);
    tx_cfg = cfg;
    tx_dx  = dx;
  endtask

  task automatic finish_tx(ref tx_result_t result, input bit check_phase = 1);
    frame_cfg_t  cfg;
    logic [39:0] dx;
    logic [31:0] value;
    bit          seen;
    longint      at;
    longint      frame_cycles;
    int          pulses_before;
    cfg = tx_cfg;
    dx  = tx_dx;
    pulses_before = tx_pulses_before;

    if (result.late) begin
      wait_event(NVU_EVT_LATE, 64, seen, at);
      check_true($sformatf("LATE event, frame %0d", frame_id), seen);
      repeat (4) @(posedge clk);
      wait_idle(64, seen);
      check_true("idle after late", seen);
      check_eq("no pulse from a late frame", pulses_before, pulse_count);
      rd(NVU_REG_IRQ_PEND, value);
      check_eq("no TX_DONE from a late frame", 0, value[NVU_EVT_TX_DONE]);
      pulse_window = 1'b0;
      return;
    end

    // phase while waiting and sending
    frame_cycles = result.last_cycle - result.ctrl_cycle + 64;
    while (1) begin
      longint cycle;
      logic [3:0] phase;
      rd(NVU_REG_STATUS, value);
      cycle = last_access_cycle;
      phase = value[3:0];
      if (check_phase) begin
        if (cycle < result.first_cycle - 3 && cycle > result.ctrl_cycle + 3)
          check_true("phase before the first sample", phase == NVU_PH_TX_WAIT, phase_name(phase));
        else if (cycle > result.first_cycle + 3 && cycle < result.last_cycle - 3)
          check_true("phase while sending",
                     phase inside {NVU_PH_TX_SHR, NVU_PH_TX_STS, NVU_PH_TX_DATA, NVU_PH_TX_END},
                     phase_name(phase));
        if (cycle > result.first_cycle + 3 && cycle < result.rmarker / 1024 - 3)
          check_true("phase in the SHR", phase == NVU_PH_TX_SHR, phase_name(phase));
        if (cycle > result.ctrl_cycle + 1 && cycle < result.last_cycle - 3)
          check_eq("BUSY while sending", 1, value[NVU_STATUS_BUSY]);
      end
      if (cycle > result.last_cycle + 16) break;
      if (sys_cycle - result.ctrl_cycle > frame_cycles + 64) break;
      repeat ($urandom_range(frame_cycles > 20000 ? 3000 : 60, 0)) @(posedge clk);
    end
    pulse_window = 1'b0;

    // completion
    rd(NVU_REG_STATUS, value);
    check_eq("PHASE idle after the frame", NVU_PH_IDLE, value[3:0]);
    check_eq("BUSY clear after the frame", 0, value[NVU_STATUS_BUSY]);
    rd(NVU_REG_IRQ_PEND, value);
    check_eq($sformatf("TX_DONE, frame %0d", frame_id), 1, value[NVU_EVT_TX_DONE]);
    check_eq("no LATE", 0, value[NVU_EVT_LATE]);
    check_eq($sformatf("afe_tx_en rise, frame %0d", frame_id), result.first_cycle, tx_en_rise);
    check_eq($sformatf("afe_tx_en fall, frame %0d", frame_id), result.last_cycle + 1, tx_en_fall);
    check_eq($sformatf("pulse count, frame %0d", frame_id), expected_pulse_count(cfg),
             pulse_count - pulses_before);

    // result set
    res_number++;
    rd(NVU_REG_RES_FRAME, value);
    check_eq("RES_FRAME set number", 16'(res_number), value[15:0]);
    check_eq("RES_FRAME.IS_TX", 1, value[NVU_RES_IS_TX]);
    check_eq("RES_FRAME.FAILED", 0, value[NVU_RES_FAILED]);
    rd(NVU_REG_TX_TS_LO, value);
    check_eq($sformatf("TX_TS_LO, dx 0x%010h ant %0d", dx, cfg.ant_tx), result.tx_ts[31:0], value);
    dump($sformatf("T %0d tx_ts_lo %0d", frame_id, value));
    rd(NVU_REG_TX_TS_HI, value);
    check_eq("TX_TS_HI", result.tx_ts[39:32], value);
    dump($sformatf("T %0d tx_ts_hi %0d", frame_id, value));
    wr(NVU_REG_IRQ_PEND, 32'h3FFFF);
  endtask

  task automatic send_frame(frame_cfg_t tables, bit delayed, longint lead_samples,
                            output tx_result_t result, input bit commit = 1, input bit check_phase = 1);
    start_tx(tables, delayed, lead_samples, result, commit);
    finish_tx(result, check_phase);
  endtask

  // ============================================================================
  // Status helpers
  // ============================================================================
  task automatic check_status(string what, logic [3:0] phase, bit busy);
    logic [31:0] status;
    rd(NVU_REG_STATUS, status);
    check_eq({what, ": STATUS.PHASE"}, phase, status[3:0]);
    check_eq({what, ": STATUS.BUSY"}, busy, status[NVU_STATUS_BUSY]);
    check_eq({what, ": STATUS.DIRTY"}, model_dirty, status[NVU_STATUS_DIRTY]);
  endtask

  task automatic read_all_registers();
    foreach (reg_map[i]) rd_check(reg_map[i].offset);
  endtask

  function automatic logic [31:0] random_legal(int index);
    logic [31:0] value;
    value = $urandom;
    if (reg_map[index].offset == NVU_REG_PSR) value = $urandom_range(NVU_PSR_MAX, NVU_PSR_MIN);
    if (reg_map[index].offset == NVU_REG_ACQ_CFG) value[4:0] = $urandom_range(NVU_M_MAX, NVU_M_MIN);
    return value;
  endfunction

  // ============================================================================
  // Register tests
  // ============================================================================
  task automatic check_reset_values();
    logic [31:0] value;
    foreach (reg_map[i]) begin
      rd(reg_map[i].offset, value);
      if (reg_map[i].offset != NVU_REG_SYS_TIME_LO)
        check_eq($sformatf("reset value of %s", reg_map[i].name), reg_map[i].reset, value);
    end
    check_status("after reset", NVU_PH_IDLE, 0);
    check_eq("afe_gain after reset", {5'd16, 5'd16}, afe_gain);
    check_eq("irq after reset", 0, irq);
  endtask

  task automatic t_reg_reset();
    logic [31:0] value;
    for (int round = 0; round < 3; round++) begin
      apply_reset();

      check_reset_values();

      // windows before any CIR
      for (int k = 0; k < 8; k++) begin
        rd(NVU_WIN_CIR0 + 16'(8 * $urandom_range(511, 0) + 4 * (k % 2)), value);
        check_eq("chain 0 CIR before publish", 0, value);
        rd(NVU_WIN_CIR1 + 16'(8 * $urandom_range(511, 0) + 4 * (k % 2)), value);
        check_eq("chain 1 CIR before publish", 0, value);
      end
      rd(NVU_REG_STATUS, value);
      check_eq("STATUS.CIR_VALID before publish", 0, value[NVU_STATUS_CIR_VALID]);

      // disturb everything before the next reset
      foreach (reg_map[i])
        if (reg_map[i].access == ACC_RW || reg_map[i].access == ACC_WO)
          wr(reg_map[i].offset, random_legal(i));
      wr(NVU_REG_CTRL, 32'h1 << NVU_CTRL_COMMIT);
      for (int k = 0; k < 8; k++) wr(NVU_WIN_TX_BUF + 16'(4 * $urandom_range(255, 0)), $urandom);
    end
  endtask

  task automatic t_reg_access();
    int          psr_values[9] = '{0, 1, 31, 32, 33, 4095, 4096, 4097, 8191};
    logic [15:0] holes[13] = '{16'h0028, 16'h003C, 16'h0090, 16'h00BC, 16'h0104, 16'h013C,
                               16'h01A8, 16'h0FFC, 16'h1800, 16'h1FFC, 16'h4000, 16'h8000,
                               16'hFFFC};
    logic [31:0] value;
    logic [31:0] original;
    logic        err;
    logic [15:0] addr;
    apply_reset();

    // RW and WO read back
    for (int round = 0; round < 4; round++) begin
      foreach (reg_map[i])
        if (reg_map[i].access == ACC_RW || reg_map[i].access == ACC_WO)
          wr(reg_map[i].offset, random_legal(i));
      reg_map.shuffle();
      read_all_registers();
    end
    check_status("after shadow writes", NVU_PH_IDLE, 0);
    wr(NVU_REG_CTRL, 32'h1 << NVU_CTRL_COMMIT);
    check_status("after COMMIT", NVU_PH_IDLE, 0);

    // non-shadow writes leave DIRTY clear
    wr(NVU_REG_IRQ_EN, $urandom);
    wr(NVU_REG_HOLD, 0);
    wr(NVU_REG_CODE0 + 4, $urandom);
    wr(NVU_REG_STS_KEY0, $urandom);
    check_status("after non-shadow writes", NVU_PH_IDLE, 0);

    // PSR and M limits
    foreach (psr_values[k]) begin
      wr(NVU_REG_PSR, psr_values[k]);
      rd_check(NVU_REG_PSR);
    end
    wr(NVU_REG_CTRL, 32'h1 << NVU_CTRL_COMMIT);
    wr(NVU_REG_PSR, 31);
    check_status("rejected PSR write leaves DIRTY clear", NVU_PH_IDLE, 0);
    for (int m = 0; m < 32; m++) begin
      wr(NVU_REG_ACQ_CFG, {16'h0, 8'($urandom), 3'($urandom), 5'(m)});
      rd_check(NVU_REG_ACQ_CFG);
    end

    // RO writes
    foreach (reg_map[i])
      if (reg_map[i].access == ACC_RO) begin
        wr(reg_map[i].offset, $urandom);
        rd_check(reg_map[i].offset);
      end

    // misaligned and partial accesses
    for (int k = 0; k < 24; k++) begin
      addr = reg_map[$urandom_range(reg_map.size() - 1, 0)].offset | 16'($urandom_range(3, 1));
      reg_access(1'b1, addr, $urandom, 4'hF, value, err);
      reg_access(1'b0, addr, 0, 4'h0, value, err);
    end
    for (int k = 0; k < 24; k++) begin
      logic [3:0] strb;
      strb = 4'($urandom_range(14, 0));
      case (k % 4)
        0: addr = NVU_REG_MODE;
        1: addr = NVU_REG_CODE0 + 16'(4 * $urandom_range(7, 0));
        2: addr = NVU_WIN_TX_BUF + 16'(4 * $urandom_range(255, 0));
        default: addr = NVU_REG_IRQ_EN;
      endcase
      reg_access(1'b1, addr, $urandom, strb, value, err);
      rd_check(addr);
    end

    // unmapped addresses
    foreach (holes[k]) begin
      reg_access(1'b1, holes[k], $urandom, 4'hF, value, err);
      reg_access(1'b0, holes[k], 0, 4'h0, value, err);
    end
    for (int k = 0; k < 40; k++) begin
      addr = 16'($urandom) & 16'hFFFC;
      reg_access(1'b1, addr, $urandom, 4'hF, value, err);
      reg_access(1'b0, addr, 0, 4'h0, value, err);
    end
    read_all_registers();

    // TX buffer, RX buffer and CIR windows
    for (int k = 0; k < 32; k++) wr(NVU_WIN_TX_BUF + 16'(4 * $urandom_range(255, 0)), $urandom);
    foreach (txbuf_model[w]) rd_check(NVU_WIN_TX_BUF + 16'(4 * w));
    for (int k = 0; k < 8; k++) begin
      wr(NVU_WIN_RX_BUF + 16'(4 * $urandom_range(255, 0)), $urandom);
      rd_check(NVU_WIN_RX_BUF + 16'(4 * $urandom_range(255, 0)));
      wr(NVU_WIN_CIR0 + 16'(4 * $urandom_range(1023, 0)), $urandom);
      wr(NVU_WIN_CIR1 + 16'(4 * $urandom_range(1023, 0)), $urandom);
    end

    // CTRL
    rd_check(NVU_REG_CTRL);
    rd(NVU_REG_RES_FRAME, original);
    wr(NVU_REG_CTRL, (32'h1 << NVU_CTRL_TX_START) | (32'h1 << NVU_CTRL_RX_START));
    wr(NVU_REG_CTRL, (32'h1 << NVU_CTRL_TX_START) | (32'h1 << NVU_CTRL_RX_START) |
                         (32'h1 << NVU_CTRL_DELAYED));
    repeat (40) @(posedge clk);
    check_status("TX_START with RX_START", NVU_PH_IDLE, 0);
    check_eq("no afe_tx_en after TX_START with RX_START", -1, tx_en_rise);
    check_eq("no afe_rx_en after TX_START with RX_START", -1, rx_en_rise);
    rd(NVU_REG_RES_FRAME, value);
    check_eq("RES_FRAME after TX_START with RX_START", original, value);

    // ABORT while idle
    wr(NVU_REG_IRQ_PEND, 32'h3FFFF);
    wr(NVU_REG_CTRL, 32'h1 << NVU_CTRL_ABORT);
    repeat (NVU_ABORT_BOUND + 4) @(posedge clk);
    rd(NVU_REG_IRQ_PEND, value);
    check_eq("ABORT while idle raises no event", 0, value);

    // HOLD and HELD
    wr(NVU_REG_HOLD, 1);
    @(posedge clk);
    rd(NVU_REG_STATUS, value);
    check_eq("STATUS.HELD after HOLD", 1, value[NVU_STATUS_HELD]);
    wr(NVU_REG_HOLD, 0);
    @(posedge clk);
    rd(NVU_REG_STATUS, value);
    check_eq("STATUS.HELD after HOLD clear", 0, value[NVU_STATUS_HELD]);

    // back-to-back traffic
    host.idle_max = 0;
    for (int k = 0; k < 64; k++) begin
      int index;
      index = $urandom_range(reg_map.size() - 1, 0);
      if ($urandom_range(1, 0) && reg_map[index].access == ACC_RW) wr(reg_map[index].offset, random_legal(index));
      else rd_check(reg_map[index].offset);
    end
    host.idle_max = 3;
  endtask

  // shadow set against committed set, seen in the frames sent
  task automatic t_reg_shadow();
    frame_cfg_t cfg;
    tx_result_t result;
    logic [31:0] value;
    apply_reset();
    mode_name = "shadow";
    cfg = default_cfg();
    random_code(cfg);
    random_sfd(cfg);
    program_tables(cfg);
    program_shadow(cfg);
    wr(NVU_REG_CTRL, 32'h1 << NVU_CTRL_COMMIT);
    clear_events();

    // committed set A
    send_frame(cfg, 0, 0, result, 0);

    // shadow set B, not committed, so the frame still uses A
    cfg.psr = 40 + $urandom_range(20, 0);
    cfg.sfd_len = 1;
    cfg.prf = 1;
    cfg.ant_tx = $urandom;
    program_shadow(cfg);
    check_status("shadow written", NVU_PH_IDLE, 0);
    rd_check(NVU_REG_MODE);
    rd_check(NVU_REG_PSR);
    send_frame(cfg, 0, 0, result, 0);
    check_status("after an uncommitted frame", NVU_PH_IDLE, 0);

    // COMMIT with the start, so B is used
    send_frame(cfg, 1, 300 + $urandom_range(200, 0), result, 1);
    check_status("after a committed frame", NVU_PH_IDLE, 0);

    // ABORT with a start and COMMIT: the commit stands, the start is dropped
    cfg.psr = 33;
    program_shadow(cfg);
    wr(NVU_REG_CTRL, (32'h1 << NVU_CTRL_ABORT) | (32'h1 << NVU_CTRL_TX_START) |
                         (32'h1 << NVU_CTRL_COMMIT));
    repeat (64) @(posedge clk);
    check_status("ABORT with TX_START and COMMIT", NVU_PH_IDLE, 0);
    rd(NVU_REG_IRQ_PEND, value);
    check_eq("no event from ABORT with a start while idle", 0, value);
    send_frame(cfg, 0, 0, result, 0);
  endtask

  // ============================================================================
  // Reset in traffic
  // ============================================================================
  task automatic t_reset_traffic();
    logic [31:0] value;
    logic        err;
    frame_cfg_t  cfg;
    tx_result_t  result;
    logic [39:0] now;
    longint      at;
    apply_reset();
    host.wait_max = 64;

    // read held through reset
    for (int round = 0; round < 3; round++) begin
      check_waits = 0;
      #($urandom_range(7000, 500) * 1ps);
      rst_n = 1'b0;
      @(negedge clk);
      dump($sformatf("Z %0d", abs_cycle));
      fork
        begin
          host.apb_read(NVU_REG_ID, value, err);
        end
        begin
          repeat ($urandom_range(6, 2)) @(posedge clk);
          #($urandom_range(7000, 500) * 1ps);
          rst_n = 1'b1;
          dump($sformatf("R %0d", abs_cycle));
        end
      join
      model_reset();
      txbuf_model.delete();
        log_access(0, NVU_REG_ID, value, 4'h0, err);
      check_eq("held read completes one cycle after reset ends", 1, sys_of_abs(host.done_cycle));
      check_eq("held read data", NVU_ID_VALUE, value);
      check_eq("held read pslverr", 0, err);
      check_waits = 1;
      read_time(now, at);
    end

    // write started in the last reset cycle
    rst_n = 1'b0;
    @(negedge clk);
    dump($sformatf("Z %0d", abs_cycle));
    repeat (3) @(posedge clk);
    #3ns;
    rst_n = 1'b1;
    dump($sformatf("R %0d", abs_cycle));
    model_reset();
    txbuf_model.delete();
    @(posedge clk);
    #1;
    check_waits = 0;
    host.idle_max = 0;
    host.apb_write(NVU_REG_MODE, 32'h0000_0105, 4'hF, err);
    log_access(1, NVU_REG_MODE, 32'h0000_0105, 4'hF, err);
    check_eq("write held from the last reset cycle completes in cycle 1", 1, sys_of_abs(host.done_cycle));
    check_eq("first write after reset pslverr", 0, err);
    model_value[NVU_REG_MODE] = 32'h105;
    model_dirty = 1;
    check_waits = 1;
    rd_check(NVU_REG_MODE);
    check_status("after the first write", NVU_PH_IDLE, 0);
    host.idle_max = 3;

    // reset asserted in the wait state of a TX buffer write
    for (int round = 0; round < 3; round++) begin
      logic [15:0] addr;
      logic [31:0] data;
      addr = NVU_WIN_TX_BUF + 16'(4 * $urandom_range(255, 0));
      data = $urandom;
      check_waits = 0;
      fork
        host.apb_write(addr, data, 4'hF, err);
        begin
          wait (psel && penable);
          @(negedge clk);
          #($urandom_range(6000, 500) * 1ps);
          rst_n = 1'b0;
          @(negedge clk);
          dump($sformatf("Z %0d", abs_cycle));
          repeat ($urandom_range(5, 1)) @(posedge clk);
          #($urandom_range(7000, 500) * 1ps);
          rst_n = 1'b1;
          dump($sformatf("R %0d", abs_cycle));
        end
      join
      model_reset();
      txbuf_model.delete();
        // the buffer wait state may be served again after reset
      check_eq("buffer write held through reset completes in cycle 2", 2,
               sys_of_abs(host.done_cycle));
      log_access(1, addr, data, 4'hF, err);
      check_eq("buffer write held through reset pslverr", 0, err);
      txbuf_model[addr[9:2]] = data;
      check_waits = 1;
      rd_check(addr);
      read_all_registers();
    end

    // reset in the middle of a frame
    for (int round = 0; round < 2; round++) begin
      int wait_cycles;
      cfg = default_cfg();
      random_code(cfg);
      random_sfd(cfg);
      cfg.psr = 300;
      program_tables(cfg);
      program_shadow(cfg);
      frame_id++;
      wr(NVU_REG_CTRL, (32'h1 << NVU_CTRL_COMMIT) | (32'h1 << NVU_CTRL_TX_START));
      record_frame(frame_id, committed_cfg(cfg), 0, 0, last_access_cycle, 0);
      pulse_window = 1'b1;
      wait_cycles = $urandom_range(3000, 100);
      repeat (wait_cycles) @(posedge clk);
      check_eq("afe_tx_en before the reset", 1, afe_tx_en);
      apply_reset();
      pulse_window = 1'b0;
      check_reset_values();
      check_status("after a reset in a frame", NVU_PH_IDLE, 0);
      read_time(now, at);

      // and the same during reception
      rx_window = 1'b1;
      wr(NVU_REG_CTRL, 32'h1 << NVU_CTRL_RX_START);
      repeat ($urandom_range(400, 20)) @(posedge clk);
      check_eq("afe_rx_en before the reset", 1, afe_rx_en);
      apply_reset();
      check_reset_values();
    end

    // a clean frame afterwards
    cfg = default_cfg();
    program_tables(cfg);
    program_shadow(cfg);
    clear_events();
    send_frame(cfg, 1, 200, result);
    host.wait_max = 8;
  endtask

  // ============================================================================
  // Pulse port against the air format
  // ============================================================================
  function automatic void parse_list(string text, ref int values[$]);
    int value;
    int start;
    values.delete();
    start = 0;
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == ",") begin
        if (i > start && $sscanf(text.substr(start, i - 1), "%d", value) == 1) values.push_back(value);
        start = i + 1;
      end
    end
  endfunction

  task automatic t_tx_pulse();
    int         prf;
    int         code_len;
    string      psr_text;
    int         psr_list[$];
    frame_cfg_t cfg;
    tx_result_t result;
    int         count;
    if (!$value$plusargs("prf=%d", prf)) prf = 0;
    if (!$value$plusargs("code=%d", code_len)) code_len = 0;
    if (!$value$plusargs("psr=%s", psr_text)) psr_text = "32,64";
    parse_list(psr_text, psr_list);
    apply_reset();
    wr(NVU_REG_IRQ_EN, 32'h1 << NVU_EVT_TX_DONE);
    count = 0;
    foreach (psr_list[p]) begin
      for (int sfd = 0; sfd < 2; sfd++) begin
        cfg = default_cfg();
        cfg.prf = prf;
        cfg.code_len = code_len;
        cfg.sfd_len = sfd;
        cfg.psr = psr_list[p];
        if (count == 0) begin
          if (code_len) begin
            cfg.code = '{EXAMPLE_CODE127_0, EXAMPLE_CODE127_1, EXAMPLE_CODE127_2, EXAMPLE_CODE127_3,
                         EXAMPLE_CODE127_4, EXAMPLE_CODE127_5, EXAMPLE_CODE127_6, EXAMPLE_CODE127_7};
          end
          cfg.sfd_table = sfd ? EXAMPLE_SFD16 : EXAMPLE_SFD8;
        end else begin
          random_code(cfg);
          random_sfd(cfg);
        end
        cfg.ant_tx = $urandom;
        mode_name = $sformatf("prf %s code %0d sfd %0d psr %0d", prf ? "124.8" : "62.4",
                              code_length(cfg), sfd_symbols(cfg), cfg.psr);
        program_tables(cfg);
        program_shadow(cfg);
        clear_events();
        send_frame(cfg, count % 3 != 2, NVU_TX_SETUP_CYC * 8 + $urandom_range(3000, 0), result);
        count++;
      end
    end
  endtask

  // STS and payload frames
  task automatic t_tx_full();
    frame_cfg_t cfg;
    tx_result_t result;
    int         segments[4] = '{1, 2, 0, 4};
    apply_reset();
    for (int k = 0; k < 4; k++) begin
      cfg = default_cfg();
      cfg.prf = k % 2;
      cfg.code_len = k == 3;
      random_code(cfg);
      random_sfd(cfg);
      cfg.psr = 32 + $urandom_range(16, 0);
      cfg.sts = segments[k] == 4 ? 2'd3 : 2'(segments[k]);
      cfg.payload = k != 3;
      cfg.rate = k % 3 == 1;
      cfg.tx_len = k == 2 ? 0 : $urandom_range(40, 1);
      cfg.sts_frame = $urandom;
      foreach (cfg.key[i]) cfg.key[i] = $urandom;
      foreach (cfg.iv[i]) cfg.iv[i] = $urandom;
      cfg.ant_tx = $urandom;
      mode_name = $sformatf("sts %0d payload %0d rate %0d len %0d", segments[k], cfg.payload,
                            cfg.rate, cfg.tx_len);
      program_tables(cfg);
      for (int w = 0; w < 256; w++) wr(NVU_WIN_TX_BUF + 16'(4 * w), $urandom);
      program_shadow(cfg);
      clear_events();
      send_frame(cfg, k != 1, NVU_TX_SETUP_CYC * 8 + $urandom_range(2000, 0), result);
    end
  endtask

  // PHR and payload in every PRF, rate and code length, without STS so that the data
  // fields follow the SFD directly
  task automatic t_tx_data();
    frame_cfg_t cfg;
    tx_result_t result;
    // 39 and 80 octets fill exactly one and two RS blocks, 1, 55 and 127 end on a symbol
    int         lengths[10] = '{1, 127, 1023, 0, 55, 68, 2, 0, 39, 80};
    apply_reset();
    for (int k = 0; k < 10; k++) begin
      cfg = default_cfg();
      cfg.prf = k % 2;
      cfg.code_len = (k / 2) % 2;
      random_code(cfg);
      random_sfd(cfg);
      cfg.psr = 32 + $urandom_range(40, 0);
      cfg.sts = 2'd0;
      cfg.payload = 1'b1;
      cfg.rate = (k / 4) % 2 == (k % 2);
      cfg.tx_len = k == 7 ? $urandom_range(1023, 1) : lengths[k];
      cfg.ant_tx = $urandom;
      mode_name = $sformatf("prf %0d code %0d rate %0d len %0d", cfg.prf, cfg.code_len, cfg.rate,
                            cfg.tx_len);
      program_tables(cfg);
      for (int w = 0; w < 256; w++) wr(NVU_WIN_TX_BUF + 16'(4 * w), $urandom);
      program_shadow(cfg);
      clear_events();
      send_frame(cfg, k % 3 != 1, NVU_TX_SETUP_CYC * 8 + $urandom_range(2000, 0), result);
    end

    // Reset in the payload of a long frame, then a clean frame from the first idle cycles
    for (int round = 0; round < 2; round++) begin
      cfg = default_cfg();
      cfg.prf = round;
      random_code(cfg);
      random_sfd(cfg);
      cfg.psr = 32;
      cfg.sts = 2'd0;
      cfg.payload = 1'b1;
      cfg.rate = 1'b0;
      cfg.tx_len = 1023;
      mode_name = $sformatf("reset in payload, prf %0d", cfg.prf);
      program_tables(cfg);
      for (int w = 0; w < 256; w++) wr(NVU_WIN_TX_BUF + 16'(4 * w), $urandom);
      program_shadow(cfg);
      frame_id++;
      wr(NVU_REG_CTRL, (32'h1 << NVU_CTRL_COMMIT) | (32'h1 << NVU_CTRL_TX_START));
      record_frame(frame_id, committed_cfg(cfg), 0, 0, last_access_cycle, 0);
      pulse_window = 1'b1;
      repeat ($urandom_range(20000, 3000)) @(posedge clk);
      check_eq("afe_tx_en before the reset in the payload", 1, afe_tx_en);
      apply_reset();
      check_reset_values();
      check_status("after a reset in the payload", NVU_PH_IDLE, 0);

      cfg.tx_len = $urandom_range(200, 1);
      mode_name = $sformatf("after a reset in payload, prf %0d len %0d", cfg.prf, cfg.tx_len);
      program_tables(cfg);
      for (int w = 0; w < 256; w++) wr(NVU_WIN_TX_BUF + 16'(4 * w), $urandom);
      program_shadow(cfg);
      clear_events();
      send_frame(cfg, 1'b0, 0, result);
    end
  endtask

  // ============================================================================
  // TX timestamps and immediate timing
  // ============================================================================
  // Phase edges of a transmission with one STS segment, to the cycle. STATUS is polled back to
  // back, so each read gives the phase of its setup cycle and two reads bracket every change.
  // Only the phases are checked here, the pulses are checked by the other tests.
  task automatic t_phase_edges();
    frame_cfg_t cfg;
    tx_result_t result;
    logic [31:0] value;
    bit seen;
    longint at;
    apply_reset();
    for (int k = 0; k < 8; k++) begin
      longint prev_cycle;
      logic [3:0] prev_phase;
      longint edge_expected[4];
      logic [3:0] edge_to[4];
      bit edge_seen[4];
      cfg = default_cfg();
      cfg.prf = k[0];
      cfg.code_len = k[1];
      cfg.sfd_len = k[2];
      cfg.sts = 2'd1;
      random_code(cfg);
      random_sfd(cfg);
      cfg.psr = $urandom_range(40, 32);
      mode_name = $sformatf("frame %0d prf %0d code %0d sfd %0d", k, cfg.prf, cfg.code_len,
                            cfg.sfd_len);
      program_tables(cfg);
      program_shadow(cfg);
      clear_events();
      repeat ($urandom_range(7, 0)) @(posedge clk);
      start_tx(cfg, 0, 0, result);
      edge_to = '{NVU_PH_TX_SHR, NVU_PH_TX_STS, NVU_PH_TX_END, NVU_PH_IDLE};
      edge_expected[0] = result.first_cycle;
      edge_expected[1] = longint'(result.rmarker >> 10);
      edge_expected[2] = longint'((result.rmarker + 40'(128 * (NVU_STS_GAP + NVU_STS_ACTIVE + NVU_STS_GAP))) >> 10);
      edge_expected[3] = result.last_cycle + 1;
      edge_seen = '{0, 0, 0, 0};
      host.idle_max = 0;
      rd(NVU_REG_STATUS, value);
      prev_cycle = last_access_cycle - 1;
      prev_phase = value[3:0];
      while (prev_cycle <= result.last_cycle + 2) begin
        longint setup_cycle;
        rd(NVU_REG_STATUS, value);
        setup_cycle = last_access_cycle - 1;
        if (value[3:0] != prev_phase) begin
          for (int e = 0; e < 4; e++) begin
            if (value[3:0] == edge_to[e]) begin
              edge_seen[e] = 1'b1;
              check_true($sformatf("phase %s entered at cycle %0d", phase_name(edge_to[e]),
                                   edge_expected[e]),
                         prev_cycle < edge_expected[e] && edge_expected[e] <= setup_cycle,
                         $sformatf("between %0d and %0d", prev_cycle, setup_cycle));
            end
          end
        end
        prev_cycle = setup_cycle;
        prev_phase = value[3:0];
      end
      host.idle_max = 3;
      check_true("phase TX_SHR seen", edge_seen[0]);
      check_true("phase TX_STS seen", edge_seen[1]);
      check_true("phase IDLE seen", edge_seen[3]);
      wait_event(NVU_EVT_TX_DONE, 64, seen, at);
      check_true("TX_DONE event", seen);
      pulse_window = 1'b0;
    end
  endtask

  task automatic t_tx_ts();
    frame_cfg_t cfg;
    tx_result_t result;
    apply_reset();
    for (int k = 0; k < 16; k++) begin
      cfg = default_cfg();
      cfg.prf = $urandom_range(1, 0);
      cfg.sfd_len = $urandom_range(1, 0);
      random_code(cfg);
      random_sfd(cfg);
      cfg.psr = $urandom_range(48, 32);
      case (k % 4)
        0: cfg.ant_tx = 16'hFFFF;
        1: cfg.ant_tx = 0;
        default: cfg.ant_tx = $urandom;
      endcase
      mode_name = $sformatf("frame %0d ant %0d", k, cfg.ant_tx);
      program_tables(cfg);
      program_shadow(cfg);
      clear_events();
      send_frame(cfg, k % 3 != 0, NVU_TX_SETUP_CYC * 8 + $urandom_range(k < 8 ? 64 : 60000, 0), result);
    end
  endtask

  // ============================================================================
  // Late starts
  // ============================================================================

  task automatic start_rx(bit delayed, longint lead_samples, output rx_start_t start,
                          input bit commit = 1);
    logic [39:0] now;
    longint      read_cycle;
    logic [31:0] ctrl;
    int          saved_idle;
    saved_idle    = host.idle_max;
    host.idle_max = 0;
    read_time(now, read_cycle);
    if (delayed) begin
      start.dx = now + 40'(8 * 1024) + 40'(lead_samples * 128);
      wr(NVU_REG_DX_TIME_LO, start.dx[31:0]);
      wr(NVU_REG_DX_TIME_HI, {24'h0, start.dx[39:32]});
    end
    ctrl = 0;
    ctrl[NVU_CTRL_RX_START] = 1'b1;
    ctrl[NVU_CTRL_DELAYED] = delayed;
    ctrl[NVU_CTRL_COMMIT] = commit;
    rx_en_rise = -1;
    rx_en_fall = -1;
    rx_window  = 1'b1;
    wr(NVU_REG_CTRL, ctrl);
    host.idle_max = saved_idle;
    start.ctrl_cycle = last_access_cycle;
    if (delayed) begin
      check_eq("bench timing, RX CTRL write eight cycles after the time read", read_cycle + 8,
               start.ctrl_cycle);
      start.dx = committed_dx();
      start.late = start_is_late(start.dx, time_of(start.ctrl_cycle), NVU_RX_SETUP_CYC);
    end else begin
      start.dx = time_of(start.ctrl_cycle + NVU_RX_IMM_CYC);
      start.late = 1'b0;
    end
  endtask

  task automatic abort_now();
    wr(NVU_REG_CTRL, 32'h1 << NVU_CTRL_ABORT);
    dump($sformatf("A %0d %0d", frame_id, last_access_cycle + longint'(epoch_base)));
    repeat (NVU_ABORT_BOUND + 2) @(posedge clk);
    pulse_window = 1'b0;
    rx_window    = 1'b0;
  endtask

  task automatic t_late();
    frame_cfg_t cfg;
    tx_result_t result;
    rx_start_t  rx;
    bit         seen;
    longint     at;
    logic [31:0] value;
    longint     tx_leads[10] = '{-50000, -1000, -1, 0, 127, 128, 129, 135, 64'd1 << 31,
                                 64'h80_0000_0000 / 128 + 5};
    bit         tx_late[10] = '{1, 1, 1, 1, 1, 0, 0, 0, 0, 1};
    longint     rx_leads[9] = '{-50000, -8, -1, 0, 31, 32, 39, 64'h80_0000_0000 / 128 + 9,
                                64'd1 << 30};
    bit         rx_late[9] = '{1, 1, 1, 1, 1, 0, 0, 1, 0};
    logic [31:0] res_before;
    logic [31:0] frames_before;
    apply_reset();
    cfg = default_cfg();
    cfg.psr = 32;
    program_tables(cfg);
    program_shadow(cfg);

    // delayed TX around the setup margin
    foreach (tx_leads[k]) begin
      mode_name = $sformatf("TX lead %0d samples", tx_leads[k]);
      clear_events();
      rd(NVU_REG_RES_FRAME, res_before);
      rd(NVU_REG_FRAME_CNT, frames_before);
      start_tx(cfg, 1, tx_leads[k], result);
      check_eq("late decision of the model", tx_late[k], result.late);
      if (tx_leads[k] > 64'h1_0000 && !result.late) begin
        repeat (64) @(posedge clk);
        rd(NVU_REG_STATUS, value);
        check_eq("TX_WAIT for a distant TX", NVU_PH_TX_WAIT, value[3:0]);
        abort_now();
      end else finish_tx(result);
      if (result.late) begin
        rd(NVU_REG_RES_FRAME, value);
        check_eq("a late TX opens no result set", res_before, value);
        rd(NVU_REG_FRAME_CNT, value);
        check_eq("a late TX does not count as ended", frames_before, value);
      end
    end

    // delayed RX around the setup margin
    wr(NVU_REG_PTO, 0);
    wr(NVU_REG_FTO, 0);
    foreach (rx_leads[k]) begin
      mode_name = $sformatf("RX lead %0d samples", rx_leads[k]);
      clear_events();
      rd(NVU_REG_RES_FRAME, res_before);
      rd(NVU_REG_FRAME_CNT, frames_before);
      start_rx(1, rx_leads[k], rx);
      check_eq("late decision of the model", rx_late[k], rx.late);
      if (rx.late) begin
        rx_window = 1'b0;
        wait_event(NVU_EVT_LATE, 64, seen, at);
        check_true("LATE event for a late RX", seen);
        wait_idle(64, seen);
        check_true("idle after a late RX", seen);
        repeat (16) @(posedge clk);
        check_eq("afe_rx_en stays low after a late RX", -1, rx_en_rise);
        rd(NVU_REG_RES_FRAME, value);
        check_eq("a late RX opens no result set", res_before, value);
        rd(NVU_REG_FRAME_CNT, value);
        check_eq("a late RX does not count as ended", frames_before, value);
      end else if (rx_leads[k] < 1000) begin
        while (sys_cycle < longint'(rx.dx >> 10) + 8) @(posedge clk);
        check_eq("afe_rx_en rise at DX_TIME", longint'(rx.dx >> 10), rx_en_rise);
        rd(NVU_REG_IRQ_PEND, value);
        check_eq("no LATE for an RX in time", 0, value[NVU_EVT_LATE]);
        abort_now();
      end else begin
        repeat (64) @(posedge clk);
        rd(NVU_REG_STATUS, value);
        check_eq("RX_WAIT for a distant RX", NVU_PH_RX_WAIT, value[3:0]);
        check_eq("afe_rx_en low while waiting", -1, rx_en_rise);
        abort_now();
      end
    end
  endtask

  // ============================================================================
  // Abort
  // ============================================================================
  // The phase is polled with back-to-back reads, one every two cycles, and the
  // ABORTED interrupt is watched on irq.
  task automatic abort_check(logic [3:0] expected_phase);
    logic [31:0] value;
    longint      ctrl_cycle;
    longint      cycle;
    bit          idle_seen;
    int          saved_idle;
    saved_idle    = host.idle_max;
    host.idle_max = 0;
    rd(NVU_REG_STATUS, value);
    check_eq($sformatf("phase before abort is %s", phase_name(expected_phase)), expected_phase,
             value[3:0]);
    irq_rise = -1;
    wr(NVU_REG_CTRL, 32'h1 << NVU_CTRL_ABORT);
    ctrl_cycle = last_access_cycle;
    dump($sformatf("A %0d %0d", frame_id, ctrl_cycle + longint'(epoch_base)));
    abort_grace = 1'b1;
    fork
      begin
        while (sys_cycle < ctrl_cycle + 2) @(negedge clk);
        while (sys_cycle <= ctrl_cycle + NVU_ABORT_BOUND + 4) begin
          if (afe_tx_en !== 1'b0 || afe_rx_en !== 1'b0)
            fail("AFE enables low from W+2 after ABORT", "0 0",
                 $sformatf("%b %b at W+%0d", afe_tx_en, afe_rx_en, sys_cycle - ctrl_cycle));
          if (sys_cycle == ctrl_cycle + NVU_ABORT_BOUND + 1) begin
            pulse_window = 1'b0;
            rx_window    = 1'b0;
            abort_grace  = 1'b0;
          end
          @(negedge clk);
        end
      end
    join_none

    idle_seen = 1'b0;
    while (1) begin
      rd(NVU_REG_STATUS, value);
      cycle = last_access_cycle;
      if (value[3:0] == NVU_PH_IDLE) idle_seen = 1'b1;
      else if (idle_seen) fail("phase left IDLE after abort", "IDLE", phase_name(value[3:0]));
      if (cycle >= ctrl_cycle + NVU_ABORT_BOUND) begin
        check_eq($sformatf("PHASE %0d cycles after ABORT in %s", cycle - ctrl_cycle,
                           phase_name(expected_phase)), NVU_PH_IDLE, value[3:0]);
        check_eq("BUSY after abort", 0, value[NVU_STATUS_BUSY]);
      end
      if (cycle >= ctrl_cycle + 2 * NVU_ABORT_BOUND) break;
    end
    host.idle_max = saved_idle;
    check_true($sformatf("irq for ABORTED within the bound, abort in %s", phase_name(expected_phase)),
               irq_rise > ctrl_cycle && irq_rise <= ctrl_cycle + NVU_ABORT_BOUND + 1,
               $sformatf("rise at +%0d", irq_rise - ctrl_cycle));
    rd(NVU_REG_IRQ_PEND, value);
    check_eq("IRQ_PEND.ABORTED", 1, value[NVU_EVT_ABORTED]);
    wr(NVU_REG_IRQ_PEND, 32'h3FFFF);
    repeat (4) @(posedge clk);
    @(negedge clk);
    check_eq("irq low after W1C", 0, irq);
  endtask

  task automatic t_abort();
    frame_cfg_t  cfg;
    tx_result_t  result;
    rx_start_t   rx;
    logic [31:0] value;
    logic [31:0] res_before;
    apply_reset();
    cfg = default_cfg();
    random_code(cfg);
    random_sfd(cfg);
    program_tables(cfg);
    for (int w = 0; w < 256; w++) wr(NVU_WIN_TX_BUF + 16'(4 * w), $urandom);
    wr(NVU_REG_PTO, 0);
    wr(NVU_REG_FTO, 0);
    wr(NVU_REG_IRQ_EN, 32'h1 << NVU_EVT_ABORTED);

    for (int round = 0; round < 2; round++) begin

      // TX_WAIT
      mode_name = "TX_WAIT";
      cfg.psr = 64;
      cfg.sts = 0;
      cfg.payload = 0;
      program_shadow(cfg);
      clear_events();
      rd(NVU_REG_RES_FRAME, res_before);
      start_tx(cfg, 1, 8 * 4000, result);
      repeat ($urandom_range(2000, 10)) @(posedge clk);
      abort_check(NVU_PH_TX_WAIT);
      rd(NVU_REG_RES_FRAME, value);
      check_eq("results kept over an abort in TX_WAIT", res_before, value);

      // TX_SHR
      mode_name = "TX_SHR";
      cfg.psr = 1024;
      program_shadow(cfg);
      start_tx(cfg, 0, 0, result);
      repeat ($urandom_range(6000, 40)) @(posedge clk);
      abort_check(NVU_PH_TX_SHR);

      // TX_STS and TX_DATA are left out by +built_phases_only while the STS and the payload
      // are not transmitted
      if (!$test$plusargs("built_phases_only")) begin
        mode_name = "TX_STS";
        cfg.psr = 32;
        cfg.sts = 2'd1;
        program_shadow(cfg);
        start_tx(cfg, 0, 0, result);
        while (sys_cycle < longint'(result.rmarker >> 10) + $urandom_range(3000, 100)) @(posedge clk);
        abort_check(NVU_PH_TX_STS);
      end

      // TX_DATA
      if (!$test$plusargs("built_phases_only")) begin
        mode_name = "TX_DATA";
        cfg.sts = 0;
        cfg.payload = 1;
        cfg.tx_len = 200;
        program_shadow(cfg);
        start_tx(cfg, 0, 0, result);
        while (sys_cycle < longint'(result.rmarker >> 10) + $urandom_range(3000, 400)) @(posedge clk);
        abort_check(NVU_PH_TX_DATA);
      end

      // RX_WAIT
      mode_name = "RX_WAIT";
      start_rx(1, 8 * 5000, rx);
      repeat ($urandom_range(3000, 10)) @(posedge clk);
      abort_check(NVU_PH_RX_WAIT);

      // RX_HUNT
      mode_name = "RX_HUNT";
      start_rx(0, 0, rx);
      repeat ($urandom_range(3000, 20)) @(posedge clk);
      abort_check(NVU_PH_RX_HUNT);
    end

    // tables and buffer keep their contents
    for (int i = 0; i < NVU_CODE_WORDS; i++) rd_check(NVU_REG_CODE0 + 16'(4 * i));
    rd_check(NVU_REG_SFD_TABLE);
    for (int w = 0; w < 256; w += 7) rd_check(NVU_WIN_TX_BUF + 16'(4 * w));

    // and a frame goes out afterwards
    mode_name = "after abort";
    if ($test$plusargs("built_phases_only")) cfg.sts = 0;
    cfg.payload = 0;
    cfg.psr = 40;
    program_shadow(cfg);
    clear_events();
    send_frame(cfg, 1, 400, result);
  endtask

  // ============================================================================
  // Host writes while busy
  // ============================================================================
  task automatic busy_writes(string what);
    logic [31:0] value;
    logic [31:0] expected_err;
    model_busy = 1'b1;
    clear_events();
    expected_err = 0;

    // tables
    wr(NVU_REG_CODE0 + 16'(4 * $urandom_range(7, 0)), $urandom);
    wr(NVU_REG_SFD_TABLE, $urandom);
    expected_err[NVU_ERR_BUSY_TABLE] = 1;
    rd(NVU_REG_ERR, value);
    check_eq({what, ": ERR after table writes"}, expected_err, value);
    for (int i = 0; i < NVU_CODE_WORDS; i++) rd_check(NVU_REG_CODE0 + 16'(4 * i));
    rd_check(NVU_REG_SFD_TABLE);

    // key and IV
    wr(NVU_REG_STS_KEY0 + 16'(4 * $urandom_range(3, 0)), $urandom);
    expected_err[NVU_ERR_BUSY_KEY] = 1;
    rd(NVU_REG_ERR, value);
    check_eq({what, ": ERR after a key write"}, expected_err, value);
    wr(NVU_REG_ERR, 32'h1 << NVU_ERR_BUSY_KEY);
    wr(NVU_REG_STS_IV0 + 16'(4 * $urandom_range(3, 0)), $urandom);
    rd(NVU_REG_ERR, value);
    check_eq({what, ": ERR after an IV write"}, expected_err, value);

    // TX buffer
    wr(NVU_WIN_TX_BUF + 16'(4 * $urandom_range(255, 0)), $urandom);
    expected_err[NVU_ERR_BUSY_TXBUF] = 1;
    rd(NVU_REG_ERR, value);
    check_eq({what, ": ERR after a TX buffer write"}, expected_err, value);
    for (int w = 0; w < 256; w += 5) rd_check(NVU_WIN_TX_BUF + 16'(4 * w));
    rd(NVU_REG_IRQ_PEND, value);
    check_eq({what, ": BUSY_WR event"}, 1, value[NVU_EVT_BUSY_WR]);

    // starts while busy
    wr(NVU_REG_CTRL, 32'h1 << NVU_CTRL_TX_START);
    expected_err[NVU_ERR_CMD_BUSY] = 1;
    rd(NVU_REG_ERR, value);
    check_eq({what, ": ERR.CMD_BUSY after TX_START"}, expected_err, value);
    wr(NVU_REG_ERR, 32'h1 << NVU_ERR_CMD_BUSY);
    expected_err[NVU_ERR_CMD_BUSY] = 0;
    rd(NVU_REG_ERR, value);
    check_eq({what, ": W1C of CMD_BUSY alone"}, expected_err, value);
    wr(NVU_REG_CTRL, (32'h1 << NVU_CTRL_RX_START) | (32'h1 << NVU_CTRL_DELAYED));
    expected_err[NVU_ERR_CMD_BUSY] = 1;
    rd(NVU_REG_ERR, value);
    check_eq({what, ": ERR.CMD_BUSY after RX_START"}, expected_err, value);

    // shadow writes and COMMIT are allowed and leave the operation alone
    wr(NVU_REG_PSR, $urandom_range(4096, 32));
    wr(NVU_REG_MODE, $urandom);
    check_status({what, ": shadow write while busy"}, what == "TX" ? NVU_PH_TX_SHR : NVU_PH_RX_HUNT, 1);
    wr(NVU_REG_CTRL, 32'h1 << NVU_CTRL_COMMIT);
    check_status({what, ": COMMIT while busy"}, what == "TX" ? NVU_PH_TX_SHR : NVU_PH_RX_HUNT, 1);

    // sticky until cleared
    repeat (100) @(posedge clk);
    rd(NVU_REG_ERR, value);
    check_eq({what, ": ERR sticky"}, expected_err, value);
    wr(NVU_REG_ERR, 32'h3F);
    rd(NVU_REG_ERR, value);
    check_eq({what, ": ERR after W1C"}, 0, value);
    model_busy = 1'b0;
  endtask

  task automatic t_busy();
    frame_cfg_t cfg;
    tx_result_t result;
    rx_start_t  rx;
    apply_reset();
    cfg = default_cfg();
    random_code(cfg);
    random_sfd(cfg);
    foreach (cfg.key[i]) cfg.key[i] = $urandom;
    foreach (cfg.iv[i]) cfg.iv[i] = $urandom;
    cfg.psr = 512;
    program_tables(cfg);
    for (int w = 0; w < 256; w++) wr(NVU_WIN_TX_BUF + 16'(4 * w), $urandom);
    program_shadow(cfg);
    clear_events();

    // during a frame, whose pulses must still follow the old tables
    mode_name = "TX";
    start_tx(cfg, 0, 0, result);
    repeat (40) @(posedge clk);
    busy_writes("TX");
    finish_tx(result, 0);

    // during a reception
    mode_name = "RX";
    wr(NVU_REG_PTO, 0);
    wr(NVU_REG_FTO, 0);
    wr(NVU_REG_MODE, 0);
    wr(NVU_REG_PSR, 64);
    start_rx(0, 0, rx);
    repeat (10) @(posedge clk);
    busy_writes("RX");
    abort_now();

    // the key and IV cannot be read, so a frame with STS shows that the
    // refused writes left them alone
    mode_name = "STS after refused key writes";
    cfg.psr = 32;
    cfg.sts = 2'd1;
    program_shadow(cfg);
    clear_events();
    send_frame(cfg, 0, 0, result);

    // the refused writes are accepted once idle
    for (int i = 0; i < NVU_CODE_WORDS; i++) wr(NVU_REG_CODE0 + 16'(4 * i), $urandom);
    for (int w = 0; w < 256; w += 9) wr(NVU_WIN_TX_BUF + 16'(4 * w), $urandom);
    for (int i = 0; i < NVU_CODE_WORDS; i++) rd_check(NVU_REG_CODE0 + 16'(4 * i));
    for (int w = 0; w < 256; w += 9) rd_check(NVU_WIN_TX_BUF + 16'(4 * w));
    rd_check(NVU_REG_ERR);
  endtask

  // ============================================================================
  // Receive timeouts
  // ============================================================================
  task automatic t_rx_timeout();
    rx_start_t   rx;
    logic [31:0] value;
    logic [31:0] frames;
    logic [31:0] res_before;
    longint      hunt;
    int          pto;
    int          fto;
    apply_reset();
    program_tables(default_cfg());
    wr(NVU_REG_IRQ_EN, 32'h3FFFF);
    for (int k = 0; k < 8; k++) begin
      pto = $urandom_range(400, 20);
      fto = (k % 4 == 3) ? $urandom_range(pto - 5, 10) : 0;
      mode_name = $sformatf("PTO %0d FTO %0d", pto, fto);
      wr(NVU_REG_MODE, 0);
      wr(NVU_REG_PTO, pto);
      wr(NVU_REG_FTO, fto);
      clear_events();
      rd(NVU_REG_FRAME_CNT, frames);
      rd(NVU_REG_RES_FRAME, res_before);
      start_rx(k % 2, 8 * $urandom_range(600, 8), rx);
      hunt = longint'(rx.dx >> 10);
      while (sys_cycle < hunt + pto + 24) @(posedge clk);

      check_eq("afe_rx_en rise at the first hunting cycle", hunt, rx_en_rise);
      if (fto != 0)
        check_true("afe_rx_en fall at FTO", rx_en_fall >= hunt + fto && rx_en_fall <= hunt + fto + 2,
                   $sformatf("fall at +%0d", rx_en_fall - hunt));
      else
        check_true("afe_rx_en fall at PTO", rx_en_fall >= hunt + pto && rx_en_fall <= hunt + pto + 2,
                   $sformatf("fall at +%0d", rx_en_fall - hunt));
      rx_window = 1'b0;
      rd(NVU_REG_IRQ_PEND, value);
      check_eq("PTO event", fto == 0, value[NVU_EVT_PTO]);
      check_eq("FTO event", fto != 0, value[NVU_EVT_FTO]);
      check_eq("no RX_DONE", 0, value[NVU_EVT_RX_DONE]);
      check_eq("no REARM", 0, value[NVU_EVT_REARM]);
      check_status("after a timeout", NVU_PH_IDLE, 0);
      rd(NVU_REG_RES_FRAME, value);
      check_eq("failed RX opens a set", 16'(res_before[15:0] + 1), value[15:0]);
      check_eq("RES_FRAME.FAILED", 1, value[NVU_RES_FAILED]);
      check_eq("RES_FRAME.IS_TX", 0, value[NVU_RES_IS_TX]);
      check_eq("RES_FRAME.STATS_VALID", 1, value[NVU_RES_STATS_VALID]);
      check_eq("RES_FRAME.TS_VALID", 0, value[NVU_RES_TS_VALID]);
      rd(NVU_REG_FRAME_CNT, value);
      check_eq("FRAME_CNT counts the failed RX", frames + 1, value);
    end

    // no timeout keeps hunting
    mode_name = "no timeout";
    wr(NVU_REG_PTO, 0);
    wr(NVU_REG_FTO, 0);
    start_rx(0, 0, rx);
    repeat (3000) @(posedge clk);
    check_status("hunting without timeouts", NVU_PH_RX_HUNT, 1);
    check_eq("afe_rx_en while hunting", 1, afe_rx_en);
    abort_now();
  endtask

  // ============================================================================
  // COMMIT racing with auto re-arm
  // ============================================================================
  task automatic next_rearm(output longint rise);
    longint start;
    start = sys_cycle;
    while (irq_rises.size() == 0 && sys_cycle - start < 4000) @(negedge clk);
    if (irq_rises.size() == 0) begin
      fail("REARM interrupt", "a rise", "none");
      rise = sys_cycle;
      return;
    end
    rise = irq_rises.pop_front();
    wr(NVU_REG_IRQ_PEND, 32'h1 << NVU_EVT_REARM);
  endtask

  // The sequencer copies the committed set in the first REARM cycle, one
  // cycle after the PTO expiry at H + PTO, and hunts again three cycles later
  // when the CIR is idle, which it is on noise. A COMMIT completing before the
  // copy cycle reaches that re-arm, one completing in it or later does not.
  task automatic t_commit_rearm();
    rx_start_t   rx;
    logic [31:0] value;
    longint      rise;
    longint      hunt;
    longint      copy;
    longint      latency;
    int          pto_a;
    int          pto_b;
    int          active;
    int          other;
    int          delta;
    bit          reached;
    apply_reset();
    program_tables(default_cfg());
    pto_a = 60 + $urandom_range(16, 0);
    pto_b = pto_a + 30 + $urandom_range(16, 0);
    mode_name = $sformatf("PTO %0d and %0d", pto_a, pto_b);
    wr(NVU_REG_MODE, 32'h1 << NVU_MODE_REARM);
    wr(NVU_REG_PTO, pto_a);
    wr(NVU_REG_FTO, 0);
    wr(NVU_REG_IRQ_EN, 32'h1 << NVU_EVT_REARM);
    clear_events();
    host.idle_max = 0;
    irq_rises.delete();
    start_rx(0, 0, rx);
    active = pto_a;
    hunt = rx.ctrl_cycle + NVU_RX_IMM_CYC;
    copy = hunt + active + 1;

    // first re-arm fixes the interrupt latency
    next_rearm(rise);
    check_eq("afe_rx_en rise at W+4", hunt, rx_en_rise);
    latency = rise - copy;
    check_true("REARM interrupt one to three cycles after the copy", latency >= 1 && latency <= 3,
               $sformatf("%0d", latency));
    rd(NVU_REG_STATUS, value);
    check_eq("phase after a re-arm", NVU_PH_RX_HUNT, value[3:0]);
    rd(NVU_REG_RES_FRAME, value);
    check_eq("RES_FRAME.FAILED after a re-armed PTO", 1, value[NVU_RES_FAILED]);
    check_eq("afe_rx_en held through REARM", -1, rx_en_fall);

    // COMMIT from three cycles before the copy to two after
    for (int trial = 0; trial < 12; trial++) begin
      delta = trial % 6 - 3;
      hunt  = copy + 3;
      copy  = hunt + active + 1;
      other = active == pto_a ? pto_b : pto_a;
      wr(NVU_REG_PTO, other);
      while (sys_cycle < copy + delta - 2) @(negedge clk);
      wr(NVU_REG_CTRL, 32'h1 << NVU_CTRL_COMMIT);
      check_eq("bench timing, COMMIT cycle", copy + delta, last_access_cycle);
      reached = delta < 0;

      next_rearm(rise);
      check_eq($sformatf("REARM irq with COMMIT at copy %0d", delta), copy + latency, rise);
      if (!reached) begin
        hunt = copy + 3;
        copy = hunt + active + 1;
        next_rearm(rise);
        check_eq($sformatf("REARM irq one period after COMMIT at copy %0d", delta), copy + latency,
                 rise);
      end
      active = other;
    end

    // a final period under the last set
    hunt = copy + 3;
    copy = hunt + active + 1;
    next_rearm(rise);
    check_eq("REARM irq of the last set", copy + latency, rise);
    check_eq("afe_rx_en held through every REARM", -1, rx_en_fall);
    abort_now();
    host.idle_max = 3;
  endtask

  // ============================================================================
  // Restarts in quick succession
  // ============================================================================
  // Every start and re-arm loads NCO_INIT, so five or more loads fall within
  // 127 cycles here. The bound checkers must stay silent on this legal input.
  task automatic t_fast_restart();
    rx_start_t   rx;
    logic [31:0] value;
    logic [31:0] frames;
    longint      rise;
    longint      last_rise;
    longint      first;
    int          period;
    int          rearms;
    int          starts;
    apply_reset();
    program_tables(default_cfg());

    // auto re-arm on PTO = 16
    mode_name = "AUTO_REARM PTO 16";
    rearms = 300;
    period = 16 + 4;
    wr(NVU_REG_MODE, 32'h1 << NVU_MODE_REARM);
    wr(NVU_REG_PTO, 16);
    wr(NVU_REG_FTO, 0);
    wr(NVU_REG_IRQ_EN, 32'h1 << NVU_EVT_REARM);
    clear_events();
    host.idle_max = 0;
    irq_rises.delete();
    start_rx(0, 0, rx);
    last_rise = -1;
    for (int k = 0; k < rearms; k++) begin
      next_rearm(rise);
      if (last_rise >= 0)
        check_eq($sformatf("REARM period, re-arm %0d", k), period, rise - last_rise);
      last_rise = rise;
    end
    check_eq("afe_rx_en held through every REARM", -1, rx_en_fall);
    abort_now();

    // a reception ended by PTO = 1 every seven cycles
    mode_name = "PTO 1, a start every 7 cycles";
    starts = 300;
    period = 7;
    wr(NVU_REG_MODE, 0);
    wr(NVU_REG_PTO, 1);
    wr(NVU_REG_IRQ_EN, 0);
    wr(NVU_REG_CTRL, 32'h1 << NVU_CTRL_COMMIT);
    clear_events();
    rd(NVU_REG_FRAME_CNT, frames);
    rx_window = 1'b1;
    first = sys_cycle + 8;
    for (int k = 0; k < starts; k++) begin
      while (sys_cycle < first + k * period - 2) @(negedge clk);
      wr(NVU_REG_CTRL, 32'h1 << NVU_CTRL_RX_START);
      check_eq("bench timing, RX_START cycle", first + k * period, last_access_cycle);
    end
    repeat (40) @(posedge clk);
    rx_window = 1'b0;
    rd(NVU_REG_FRAME_CNT, value);
    check_eq("FRAME_CNT counts every start", frames + starts, value);
    rd(NVU_REG_ERR, value);
    check_eq("no start refused as busy", 0, value[NVU_ERR_CMD_BUSY]);
    rd(NVU_REG_IRQ_PEND, value);
    check_eq("PTO event", 1, value[NVU_EVT_PTO]);
    check_status("after the last start", NVU_PH_IDLE, 0);
    host.idle_max = 3;
  endtask

  // ============================================================================
  // Interrupts
  // ============================================================================
  task automatic t_irq();
    frame_cfg_t  cfg;
    tx_result_t  result;
    rx_start_t   rx;
    logic [31:0] value;
    longint      hunt;
    apply_reset();
    cfg = default_cfg();
    cfg.psr = 32;
    program_tables(cfg);
    program_shadow(cfg);

    // pending without enable
    mode_name = "LATE";
    start_tx(cfg, 1, -100, result);
    finish_tx(result);
    check_eq("irq with no enable", 0, irq);
    rd(NVU_REG_IRQ_PEND, value);
    check_eq("IRQ_PEND after a late TX", 32'h1 << NVU_EVT_LATE, value);

    // enable, W1C of other bits, disable, clear
    wr(NVU_REG_IRQ_EN, 32'h1 << NVU_EVT_LATE);
    repeat (2) @(posedge clk);
    @(negedge clk);
    check_eq("irq after enable", 1, irq);
    wr(NVU_REG_IRQ_PEND, ~(32'h1 << NVU_EVT_LATE));
    repeat (2) @(posedge clk);
    @(negedge clk);
    check_eq("irq after W1C of other bits", 1, irq);
    wr(NVU_REG_IRQ_EN, 32'h3FFFF & ~(32'h1 << NVU_EVT_LATE));
    repeat (2) @(posedge clk);
    @(negedge clk);
    check_eq("irq with the bit masked", 0, irq);
    wr(NVU_REG_IRQ_EN, 32'h1 << NVU_EVT_LATE);
    repeat (2) @(posedge clk);
    @(negedge clk);
    check_eq("irq unmasked again", 1, irq);
    wr(NVU_REG_IRQ_PEND, 0);
    repeat (2) @(posedge clk);
    @(negedge clk);
    check_eq("irq after W1C of zero", 1, irq);
    wr(NVU_REG_IRQ_PEND, 32'h1 << NVU_EVT_LATE);
    repeat (2) @(posedge clk);
    @(negedge clk);
    check_eq("irq after W1C", 0, irq);
    rd(NVU_REG_IRQ_PEND, value);
    check_eq("IRQ_PEND after W1C", 0, value);

    // TX_DONE after the last sample
    mode_name = "TX_DONE";
    wr(NVU_REG_IRQ_EN, 32'h1 << NVU_EVT_TX_DONE);
    irq_rise = -1;
    send_frame(cfg, 0, 0, result);
    check_true("TX_DONE irq after the last sample",
               irq_rise > result.last_cycle && irq_rise <= result.last_cycle + 16,
               $sformatf("rise at last sample %0d", irq_rise - result.last_cycle));

    // BUSY_WR
    mode_name = "BUSY_WR";
    cfg.psr = 256;
    program_shadow(cfg);
    wr(NVU_REG_IRQ_EN, 32'h1 << NVU_EVT_BUSY_WR);
    start_tx(cfg, 0, 0, result);
    repeat (30) @(posedge clk);
    check_eq("irq before the busy write", 0, irq);
    model_busy = 1'b1;
    wr(NVU_REG_SFD_TABLE, $urandom);
    model_busy = 1'b0;
    repeat (2) @(posedge clk);
    @(negedge clk);
    check_eq("irq after the busy write", 1, irq);
    wr(NVU_REG_IRQ_EN, 32'h0);
    finish_tx(result, 0);
    wr(NVU_REG_ERR, 32'h3F);

    // PTO
    mode_name = "PTO";
    wr(NVU_REG_IRQ_EN, 32'h1 << NVU_EVT_PTO);
    wr(NVU_REG_MODE, 0);
    wr(NVU_REG_PTO, 100);
    wr(NVU_REG_FTO, 0);
    clear_events();
    irq_rise = -1;
    start_rx(0, 0, rx);
    hunt = longint'(rx.dx >> 10);
    repeat (140) @(posedge clk);
    rx_window = 1'b0;
    check_true("PTO irq after the timeout event", irq_rise >= hunt + 106 && irq_rise <= hunt + 108,
               $sformatf("rise at hunt %0d", irq_rise - hunt));

    // W1C around the event. The PTO event is raised with STATS_VALID, four
    // cycles after the cycle that follows the expiry at H + PTO. A clear that
    // completes in that cycle or earlier leaves the bit set, a later one clears it.
    for (int delta = -3; delta <= 2; delta++) begin
      longint target;
      longint event_cycle;
      mode_name = $sformatf("W1C at the PTO event %0d", delta);
      clear_events();
      host.idle_max = 0;
      start_rx(0, 0, rx);
      event_cycle = rx.ctrl_cycle + NVU_RX_IMM_CYC + 100 + 1 + 4;
      target = event_cycle + delta;
      while (sys_cycle < target - 2) @(negedge clk);
      wr(NVU_REG_IRQ_PEND, 32'h1 << NVU_EVT_PTO);
      check_eq("bench timing, W1C cycle", target, last_access_cycle);
      repeat (8) @(posedge clk);
      rx_window = 1'b0;
      rd(NVU_REG_IRQ_PEND, value);
      check_eq($sformatf("PTO pending after a W1C at the event %0d", delta), delta <= 0,
               value[NVU_EVT_PTO]);
      host.idle_max = 3;
    end
  endtask

  // ============================================================================
  // Unlisted bits
  // ============================================================================
  function automatic logic [31:0] listed_bits(logic [15:0] offset);
    case (offset)
      NVU_REG_CTRL:         return 32'h0000_001F;
      NVU_REG_HOLD:         return 32'h0000_0001;
      NVU_REG_STATUS:       return 32'h0000_00FF;
      NVU_REG_IRQ_PEND:     return 32'h0003_FFFF;
      NVU_REG_IRQ_EN:       return 32'h0003_FFFF;
      NVU_REG_ERR:          return 32'h0000_007F;
      NVU_REG_SYS_TIME_HI:  return 32'h0000_00FF;
      NVU_REG_MODE:         return 32'h0000_01FF;
      NVU_REG_PSR:          return 32'h0000_1FFF;
      NVU_REG_DX_TIME_LO:   return 32'hFFFF_FF80;
      NVU_REG_DX_TIME_HI:   return 32'h0000_00FF;
      NVU_REG_NCO_INIT:     return 32'h00FF_FFFF;
      NVU_REG_AGC_CFG:      return 32'h7F7F_1F01;
      NVU_REG_DC_CFG:       return 32'h0000_000F;
      NVU_REG_ACQ_CFG:      return 32'h0000_FF1F;
      NVU_REG_CIR_CFG:      return 32'h0000_F1FF;
      NVU_REG_FP_CFG:       return 32'h0000_FFFF;
      NVU_REG_STS_CFG:      return 32'h00FF_FFFF;
      NVU_REG_TX_LEN:       return 32'h0000_03FF;
      NVU_REG_CFO_CFG:      return 32'h01FF_FFFF;
      NVU_REG_DET_CFG:      return 32'h0000_FFFF;
      NVU_REG_RES_FRAME:    return 32'h007F_FFFF;
      NVU_REG_TX_TS_HI:     return 32'h0000_00FF;
      NVU_REG_RX_TS_HI:     return 32'h0000_00FF;
      NVU_REG_RMARKER_HI:   return 32'h0000_00FF;
      NVU_REG_STS_TS_HI:    return 32'h0000_00FF;
      NVU_REG_FP_INDEX:     return 32'h0000_FFFF;
      NVU_REG_STS_FP_INDEX: return 32'h0000_FFFF;
      NVU_REG_FP_AMP:       return 32'h00FF_FFFF;
      NVU_REG_PEAK_AMP:     return 32'h00FF_FFFF;
      NVU_REG_NOISE:        return 32'h00FF_FFFF;
      NVU_REG_ACC_COUNT:    return 32'h1FFF_1FFF;
      NVU_REG_PDOA:         return 32'h0000_FFFF;
      NVU_REG_CFO_NCO:      return 32'h00FF_FFFF;
      NVU_REG_SLIPS:        return 32'h0000_FFFF;
      NVU_REG_AGC_STAT:     return 32'hFFFF_1F1F;
      NVU_REG_CIR_STAT:     return 32'h0000_0007;
      NVU_REG_DROP_CNT:     return 32'h0000_FFFF;
      NVU_REG_RX_INFO:      return 32'h000F_03FF;
      NVU_REG_RS_CORR:      return 32'h0000_07FF;
      NVU_REG_DET_STAT:     return 32'h0000_FFFF;
      default:              return 32'hFFFF_FFFF;
    endcase
  endfunction

  task automatic check_unlisted(string what);
    logic [31:0] value;
    foreach (reg_map[i]) begin
      rd(reg_map[i].offset, value);
      check_eq($sformatf("%s: unlisted bits of %s", what, reg_map[i].name), 0,
               value & ~listed_bits(reg_map[i].offset));
    end
  endtask

  task automatic t_reg_unlisted();
    logic [31:0] value;
    logic [31:0] listed;
    logic [31:0] field;
    frame_cfg_t  cfg;
    tx_result_t  result;
    rx_start_t   rx;
    longint      hunt;
    int          pto;
    apply_reset();

    // CFO_CFG upper bits alone
    mode_name = "idle";
    wr(NVU_REG_CFO_CFG, 32'hFE00_0000);
    rd(NVU_REG_CFO_CFG, value);
    check_eq("CFO_CFG after a write of 0xFE00_0000", 0, value);

    // configuration with every unlisted bit set
    for (int round = 0; round < 6; round++) begin
      mode_name = $sformatf("round %0d", round);
      foreach (reg_map[i])
        if (reg_map[i].access == ACC_RW) begin
          listed = listed_bits(reg_map[i].offset);
          field  = random_legal(i) & listed;
          field  = field | (round == 0 ? ~listed : $urandom & ~listed);
          wr(reg_map[i].offset, field);
          rd(reg_map[i].offset, value);
          check_eq($sformatf("unlisted bits of %s after a write of 0x%08h", reg_map[i].name, field),
                   0, value & ~listed);
        end
      check_unlisted("after RW writes");
    end
    wr(NVU_REG_HOLD, 0);
    wr(NVU_REG_IRQ_EN, 0);

    // W1C and CMD registers
    mode_name = "idle";
    wr(NVU_REG_IRQ_PEND, ~listed_bits(NVU_REG_IRQ_PEND));
    wr(NVU_REG_ERR, ~listed_bits(NVU_REG_ERR));
    wr(NVU_REG_CTRL, ~listed_bits(NVU_REG_CTRL));
    repeat (40) @(posedge clk);
    check_status("CTRL write of unlisted bits", NVU_PH_IDLE, 0);
    check_eq("no afe_tx_en after CTRL unlisted bits", -1, tx_en_rise);
    check_eq("no afe_rx_en after CTRL unlisted bits", -1, rx_en_rise);
    rd(NVU_REG_IRQ_PEND, value);
    check_eq("IRQ_PEND after writes of unlisted bits", 0, value);
    rd(NVU_REG_ERR, value);
    check_eq("ERR after writes of unlisted bits", 0, value);
    wr(NVU_REG_CTRL, ~listed_bits(NVU_REG_CTRL) | (32'h1 << NVU_CTRL_COMMIT));
    repeat (40) @(posedge clk);
    check_status("CTRL COMMIT with unlisted bits", NVU_PH_IDLE, 0);
    check_eq("no afe_tx_en after COMMIT with unlisted bits", -1, tx_en_rise);
    check_eq("no afe_rx_en after COMMIT with unlisted bits", -1, rx_en_rise);
    check_unlisted("idle");

    // results of a frame sent
    apply_reset();
    mode_name = "TX";
    cfg = default_cfg();
    cfg.sfd_len = 1;
    cfg.ant_tx = 16'hFFFF;
    program_tables(cfg);
    program_shadow(cfg);
    clear_events();
    send_frame(cfg, 1'b1, NVU_TX_SETUP_CYC * 8 + 64, result);
    check_unlisted("after TX");

    // results of a failed reception, with a negative NCO_INIT of -50,000
    mode_name = "RX PTO";
    pto = 600;
    wr(NVU_REG_MODE, 0);
    wr(NVU_REG_PTO, pto);
    wr(NVU_REG_NCO_INIT, 32'h00FF_3CB0);
    wr(NVU_REG_ANT_DLY, 32'hFFFF_FFFF);
    clear_events();
    start_rx(1'b0, 0, rx);
    hunt = longint'(rx.dx >> 10);
    while (sys_cycle < hunt + pto + 24) @(posedge clk);
    rx_window = 1'b0;
    rd(NVU_REG_IRQ_PEND, value);
    check_eq("PTO event", 1, value[NVU_EVT_PTO]);
    check_unlisted("after RX PTO");
  endtask

  // ============================================================================
  // Dispatch
  // ============================================================================
  task automatic run_test(string name);
    build_map();
    case (name)
      "reg_reset":     t_reg_reset();
      "reg_access":    t_reg_access();
      "reg_shadow":    t_reg_shadow();
      "reset_traffic": t_reset_traffic();
      "tx_pulse":      t_tx_pulse();
      "tx_full":       t_tx_full();
      "tx_data":       t_tx_data();
      "tx_ts":         t_tx_ts();
      "phase_edges":   t_phase_edges();
      "late":          t_late();
      "abort":         t_abort();
      "busy":          t_busy();
      "rx_timeout":    t_rx_timeout();
      "commit_rearm":  t_commit_rearm();
      "irq":           t_irq();
      "reg_unlisted":  t_reg_unlisted();
      "fast_restart":  t_fast_restart();
      default:         fail("unknown test", "a test name", name);
    endcase
  endtask

endclass

nvu_tb_env env = new;

initial begin
  forever begin
    wait (req_pending);
    env.reg_access_serve(req_write, req_addr, req_wdata, req_strb, req_rdata, req_err);
    req_pending = 1'b0;
  end
end
