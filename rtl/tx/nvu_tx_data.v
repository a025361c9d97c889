// ============================================================================
// nvu_tx_data.v : PHR and payload bit source and pulse timing
// ============================================================================
module nvu_tx_data (
    clk,
    rst_n,
    data_start,
    seq_abort,
    cfg_prf,
    cfg_rate,
    cfg_payload,
    cfg_tx_len,
    cfg_sts_segs,
    host_code,
    shr_end,
    rmarker_lane,
    host_tx_buf_rdata,
    tx_buf_rd,
    tx_buf_addr,
    data_pulse,
    data_frame,
    data_done
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_regs.vh"
  `include "nvu_tx_defs.vh"
  `include "nvu_code_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;
  input wire data_start;
  input wire seq_abort;
  input wire cfg_prf;
  input wire cfg_rate;
  input wire cfg_payload;
  input wire [NVU_TX_LEN_W-1:0] cfg_tx_len;
  input wire [NVU_STSSEG_W-1:0] cfg_sts_segs;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the first fourteen code elements seed the scrambler
  input wire [NVU_CODE_W-1:0] host_code;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire shr_end;
  input wire [NVU_LANE_W-1:0] rmarker_lane;
  input wire [NVU_APB_DW-1:0] host_tx_buf_rdata;
  output wire tx_buf_rd;
  output wire [NVU_BUF_AW-1:0] tx_buf_addr;
  output wire [NVU_LANES*NVU_PULSE_W-1:0] data_pulse;
  output wire data_frame;
  output wire data_done;

  localparam integer WORD_BITS = NVU_LANES * NVU_PULSE_W;
  localparam integer FEED_W = NVU_PHR_BITS + NVU_CONV_TAIL;
  localparam integer FEED_CNT_W = 6;
  localparam integer FIFO_W = 8;
  localparam integer FIFO_CNT_W = 4;
  localparam integer ACC_W = 14;
  localparam integer ACC_CNT_W = 4;
  localparam integer BLK_CNT_W = 6;
  localparam integer PAR_CNT_W = 4;

  localparam integer SRC_W = 3;
  localparam [2:0] SRC_IDLE = 3'd0;
  localparam [2:0] SRC_CRC = 3'd1;
  localparam [2:0] SRC_PHR = 3'd2;
  localparam [2:0] SRC_PAY = 3'd3;
  localparam [2:0] SRC_TAIL = 3'd4;
  localparam [2:0] SRC_DONE = 3'd5;

  wire clear = data_start | seq_abort;

  // ==========================================================================
  // Frame settings
  // ==========================================================================
  reg payload_q;
  reg [NVU_TX_LEN_W-1:0] len_q;
  reg [NVU_OCTETS_W-1:0] msg_len_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      payload_q <= 1'b0;
      len_q     <= {NVU_TX_LEN_W{1'b0}};
      msg_len_q <= {NVU_OCTETS_W{1'b0}};
    end else if (seq_abort) begin
      payload_q <= 1'b0;
    end else if (data_start) begin
      payload_q <= cfg_payload;
      len_q     <= cfg_tx_len;
      msg_len_q <= {1'b0, cfg_tx_len} + 11'd2;
    end
  end

  // ==========================================================================
  // CRC units
  // ==========================================================================
  // PHR header h_0..h_15, LEN and RATE sent least significant bit first
  wire [NVU_PHR_HDR_BITS-1:0] phr_header = {5'd0, cfg_rate, cfg_tx_len};
  wire [NVU_CRC_W-1:0] phr_crc;
  wire [NVU_CRC_W-1:0] pay_crc;

  // The encoders send the CRC value and never test it
  /* verilator lint_off UNUSEDSIGNAL */
  wire phr_crc_zero;
  wire pay_crc_zero;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [NVU_PHR_HDR_BITS-1:0] phr_header_q;

  nvu_dem_crc #(
      .DATA_W(NVU_PHR_HDR_BITS)
  ) u_phr_crc (
      .clk      (clk),
      .rst_n    (rst_n),
      .dem_clear(seq_abort),
      .crc_init (data_start),
      .crc_valid(data_start),
      .crc_octet(phr_header),
      .crc_value(phr_crc),
      .crc_zero (phr_crc_zero)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phr_header_q <= {NVU_PHR_HDR_BITS{1'b0}};
    end else if (data_start) begin
      phr_header_q <= phr_header;
    end
  end

  wire octet_take;
  wire [7:0] octet;
  wire octet_is_data;

  nvu_dem_crc #(
      .DATA_W(8)
  ) u_pay_crc (
      .clk      (clk),
      .rst_n    (rst_n),
      .dem_clear(seq_abort),
      .crc_init (data_start),
      .crc_valid(octet_take & octet_is_data),
      .crc_octet(octet),
      .crc_value(pay_crc),
      .crc_zero (pay_crc_zero)
  );

  // ==========================================================================
  // Payload octets
  // ==========================================================================
  reg [NVU_OCTETS_W-1:0] oct_cnt_q;
  reg [NVU_APB_DW-1:0] buf_word_q;
  reg word_ok_q;
  reg rd_pend_q;

  wire oct_left = (oct_cnt_q < msg_len_q);
  assign octet_is_data = (oct_cnt_q < {1'b0, len_q});

  wire word_need = payload_q & octet_is_data & ~word_ok_q & ~rd_pend_q;
  assign tx_buf_rd   = word_need;
  assign tx_buf_addr = oct_cnt_q[NVU_BUF_AW+1:2];

  // Data octets from the buffer word, then the CRC low and high octets
  wire crc_high = (oct_cnt_q[0] != len_q[0]);
  wire [7:0] data_octet = buf_word_q[{oct_cnt_q[1:0], 3'b000}+:8];
  wire octet_avail = octet_is_data ? word_ok_q : oct_left;

  assign octet = octet_is_data ? data_octet : (crc_high ? pay_crc[15:8] : pay_crc[7:0]);

  // ==========================================================================
  // RS symbols and blocks
  // ==========================================================================
  reg [ACC_W-1:0] acc_q;
  reg [ACC_CNT_W-1:0] acc_n_q;
  reg [BLK_CNT_W-1:0] blk_cnt_q;
  reg [PAR_CNT_W-1:0] par_cnt_q;
  reg [NVU_GF_W-1:0] cs_q;
  reg cs_valid_q;
  reg gen_on_q;

  wire cs_take;
  wire [NVU_GF_W-1:0] parity;

  wire exhausted = ~oct_left & (acc_n_q == {ACC_CNT_W{1'b0}});
  wire acc_full = (acc_n_q >= 4'd6);
  wire acc_pad = ~oct_left & (acc_n_q != {ACC_CNT_W{1'b0}});
  wire blk_full = (blk_cnt_q == NVU_RS_K[BLK_CNT_W-1:0]);
  wire blk_open = (blk_cnt_q != {BLK_CNT_W{1'b0}});

  // One coded symbol per step, parity first, then block close, then data
  wire slot_free = gen_on_q & ~cs_valid_q;
  wire emit_par = slot_free & (par_cnt_q != {PAR_CNT_W{1'b0}});
  wire close_blk = slot_free & ~emit_par & (blk_full | (exhausted & blk_open));
  wire emit_data = slot_free & ~emit_par & ~close_blk & (acc_full | acc_pad);
  wire gen_end = gen_on_q & exhausted & ~blk_open & (par_cnt_q == {PAR_CNT_W{1'b0}});

  assign octet_take = gen_on_q & ~acc_full & octet_avail & oct_left;

  nvu_tx_rs u_rs (
      .clk          (clk),
      .rst_n        (rst_n),
      .rs_clear     (clear),
      .rs_data_valid(emit_data),
      .rs_data      (acc_q[NVU_GF_W-1:0]),
      .rs_par_shift (emit_par),
      .rs_parity    (parity)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oct_cnt_q  <= {NVU_OCTETS_W{1'b0}};
      buf_word_q <= {NVU_APB_DW{1'b0}};
      word_ok_q  <= 1'b0;
      rd_pend_q  <= 1'b0;
      acc_q      <= {ACC_W{1'b0}};
      acc_n_q    <= {ACC_CNT_W{1'b0}};
      blk_cnt_q  <= {BLK_CNT_W{1'b0}};
      par_cnt_q  <= {PAR_CNT_W{1'b0}};
      cs_q       <= {NVU_GF_W{1'b0}};
      cs_valid_q <= 1'b0;
      gen_on_q   <= 1'b0;
    end else if (clear) begin
      oct_cnt_q  <= {NVU_OCTETS_W{1'b0}};
      word_ok_q  <= 1'b0;
      rd_pend_q  <= 1'b0;
      acc_q      <= {ACC_W{1'b0}};
      acc_n_q    <= {ACC_CNT_W{1'b0}};
      blk_cnt_q  <= {BLK_CNT_W{1'b0}};
      par_cnt_q  <= {PAR_CNT_W{1'b0}};
      cs_valid_q <= 1'b0;
      gen_on_q   <= data_start & cfg_payload;
    end else begin
      // Buffer word fetch
      rd_pend_q <= word_need;
      if (rd_pend_q) begin
        buf_word_q <= host_tx_buf_rdata;
        word_ok_q  <= 1'b1;
      end else if (octet_take & octet_is_data & (oct_cnt_q[1:0] == 2'b11)) begin
        word_ok_q <= 1'b0;
      end

      // Bit accumulator, octets in at the top, symbols out at the bottom
      if (octet_take) begin
        acc_q     <= acc_q | ({{(ACC_W - 8) {1'b0}}, octet} << acc_n_q);
        acc_n_q   <= acc_n_q + 4'd8;
        oct_cnt_q <= oct_cnt_q + 1'b1;
      end else if (emit_data) begin
        acc_q   <= acc_q >> NVU_GF_W;
        acc_n_q <= acc_full ? acc_n_q - 4'd6 : {ACC_CNT_W{1'b0}};
      end

      // Block and parity counts
      if (emit_data) begin
        blk_cnt_q <= blk_cnt_q + 1'b1;
      end else if (close_blk) begin
        blk_cnt_q <= {BLK_CNT_W{1'b0}};
        par_cnt_q <= NVU_RS_PAR[PAR_CNT_W-1:0];
      end else if (emit_par) begin
        par_cnt_q <= par_cnt_q - 1'b1;
      end

      // Coded symbol slot
      if (emit_data) begin
        cs_q       <= acc_q[NVU_GF_W-1:0];
        cs_valid_q <= 1'b1;
      end else if (emit_par) begin
        cs_q       <= parity;
        cs_valid_q <= 1'b1;
      end else if (cs_take) begin
        cs_valid_q <= 1'b0;
      end

      if (gen_end & ~cs_valid_q) begin
        gen_on_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Bit feed and FIFO
  // ==========================================================================
  reg [SRC_W-1:0] src_q;
  reg [FEED_W-1:0] feed_q;
  reg [FEED_CNT_W-1:0] feed_n_q;
  reg [FIFO_W-1:0] fifo_q;
  reg [FIFO_CNT_W-1:0] fifo_n_q;

  wire feed_empty = (feed_n_q == {FEED_CNT_W{1'b0}});
  wire fifo_full = (fifo_n_q == FIFO_W[FIFO_CNT_W-1:0]);
  wire push = ~feed_empty & ~fifo_full;
  wire pop;
  wire pay_wait = (src_q == SRC_PAY) & feed_empty;

  assign cs_take = pay_wait & cs_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      src_q    <= SRC_IDLE;
      feed_q   <= {FEED_W{1'b0}};
      feed_n_q <= {FEED_CNT_W{1'b0}};
    end else if (clear) begin
      src_q    <= (data_start & cfg_payload) ? SRC_CRC : SRC_IDLE;
      feed_n_q <= {FEED_CNT_W{1'b0}};
    end else begin
      if (push) begin
        feed_q   <= feed_q >> 1;
        feed_n_q <= feed_n_q - 1'b1;
      end

      case (src_q)
        // PHR bits and their tail
        SRC_CRC: begin
          src_q    <= SRC_PHR;
          feed_q   <= {{NVU_CONV_TAIL{1'b0}}, phr_crc, phr_header_q};
          feed_n_q <= FEED_W[FEED_CNT_W-1:0];
        end

        SRC_PHR: begin
          if (feed_empty) begin
            src_q <= SRC_PAY;
          end
        end

        // Coded payload symbols, bit 0 first, then the payload tail
        SRC_PAY: begin
          if (cs_take) begin
            feed_q   <= {{(FEED_W - NVU_GF_W) {1'b0}}, cs_q};
            feed_n_q <= NVU_GF_W[FEED_CNT_W-1:0];
          end else if (feed_empty & ~gen_on_q) begin
            src_q    <= SRC_TAIL;
            feed_q   <= {FEED_W{1'b0}};
            feed_n_q <= NVU_CONV_TAIL[FEED_CNT_W-1:0];
          end
        end

        SRC_TAIL: begin
          if (feed_empty) begin
            src_q <= SRC_DONE;
          end
        end

        default: begin
        end
      endcase
    end
  end

  // FIFO, oldest bit at the bottom
  wire [FIFO_CNT_W-1:0] fifo_kept = fifo_n_q - {{(FIFO_CNT_W - 1) {1'b0}}, pop};
  wire [FIFO_W-1:0] fifo_shift = pop ? (fifo_q >> 1) : fifo_q;
  wire [FIFO_W-1:0] fifo_in = {{(FIFO_W - 1) {1'b0}}, feed_q[0]} << fifo_kept;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_q   <= {FIFO_W{1'b0}};
      fifo_n_q <= {FIFO_CNT_W{1'b0}};
    end else if (clear) begin
      fifo_q   <= {FIFO_W{1'b0}};
      fifo_n_q <= {FIFO_CNT_W{1'b0}};
    end else begin
      fifo_q   <= push ? (fifo_shift | fifo_in) : fifo_shift;
      fifo_n_q <= fifo_kept + {{(FIFO_CNT_W - 1) {1'b0}}, push};
    end
  end

  // ==========================================================================
  // Modulator
  // ==========================================================================
  // Scrambler seed z_-15 = 1, then one bit per code element c_0..c_13 that is -1
  reg [NVU_SCR_W-1:0] seed;
  integer elem;

  always @(*) begin
    seed[0] = 1'b1;
    for (elem = 0; elem < NVU_SCR_W - 1; elem = elem + 1) begin
      seed[elem+1] = (host_code[2*elem+:NVU_PULSE_W] == NVU_TERN_NEG);
    end
  end

  wire run;
  wire [WORD_BITS-1:0] mod_word;
  wire mod_last;
  wire mod_ready;
  wire mod_underrun;

  nvu_tx_mod u_mod (
      .clk         (clk),
      .rst_n       (rst_n),
      .mod_clear   (clear),
      .mod_seed    (seed),
      .cfg_prf     (cfg_prf),
      .cfg_rate    (cfg_rate),
      .bit_avail   (fifo_n_q != {FIFO_CNT_W{1'b0}}),
      .bit_data    (fifo_q[0]),
      .src_done    (src_q == SRC_DONE),
      .bit_pop     (pop),
      .mod_run     (run),
      .mod_word    (mod_word),
      .mod_last    (mod_last),
      .mod_ready   (mod_ready),
      .mod_underrun(mod_underrun)
  );

  // ==========================================================================
  // Start after the STS and lane alignment
  // ==========================================================================
  // The PHR starts on the RMARKER lane, the STS being a whole number of cycles long.
  // When that lane is 0 the first PHR word is one cycle after the RMARKER's own word.
  reg [NVU_TX_TAIL_W-1:0] sts_cycles;

  always @(*) begin
    case (cfg_sts_segs)
      NVU_STS_NONE: sts_cycles = {NVU_TX_TAIL_W{1'b0}};
      NVU_STS_ONE:  sts_cycles = NVU_TX_TAIL_ONE[NVU_TX_TAIL_W-1:0];
      NVU_STS_TWO:  sts_cycles = NVU_TX_TAIL_TWO[NVU_TX_TAIL_W-1:0];
      default:      sts_cycles = NVU_TX_TAIL_FOUR[NVU_TX_TAIL_W-1:0];
    endcase
  end

  wire [NVU_TX_TAIL_W-1:0] delay =
      sts_cycles + {{(NVU_TX_TAIL_W - 1) {1'b0}}, (rmarker_lane == {NVU_LANE_W{1'b0}})};

  reg [NVU_TX_TAIL_W-1:0] wait_q;
  reg waiting_q;
  reg run_q;
  reg [NVU_LANE_W-1:0] lane_q;
  reg [WORD_BITS-1:0] prev_q;
  reg end_q;
  reg end_late_q;

  wire shr_done = shr_end & payload_q;
  wire go_now = shr_done & (cfg_sts_segs == NVU_STS_NONE) & (rmarker_lane != {NVU_LANE_W{1'b0}});
  wire go_wait = waiting_q & (wait_q == {{(NVU_TX_TAIL_W - 1) {1'b0}}, 1'b1});

  assign run = go_now | go_wait | run_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q     <= {NVU_TX_TAIL_W{1'b0}};
      waiting_q  <= 1'b0;
      run_q      <= 1'b0;
      lane_q     <= {NVU_LANE_W{1'b0}};
      prev_q     <= {WORD_BITS{1'b0}};
      end_q      <= 1'b0;
      end_late_q <= 1'b0;
    end else if (clear) begin
      waiting_q  <= 1'b0;
      run_q      <= 1'b0;
      prev_q     <= {WORD_BITS{1'b0}};
      end_q      <= 1'b0;
      end_late_q <= 1'b0;
    end else begin
      if (shr_done) begin
        lane_q    <= rmarker_lane;
        wait_q    <= delay;
        waiting_q <= ~go_now;
      end else if (waiting_q) begin
        wait_q    <= wait_q - 1'b1;
        waiting_q <= ~go_wait;
      end

      run_q      <= run & ~mod_last;
      prev_q     <= run ? mod_word : {WORD_BITS{1'b0}};
      end_q      <= run & mod_last;
      end_late_q <= end_q & (lane_q != {NVU_LANE_W{1'b0}});
    end
  end

  // Aligned words shifted onto the RMARKER lane, spilling into the next cycle
  wire [2*WORD_BITS-1:0] pair = {run ? mod_word : {WORD_BITS{1'b0}}, prev_q};
  wire [NVU_LANE_W-1:0] lane = shr_done ? rmarker_lane : lane_q;
  wire [NVU_LANE_W:0] shift = NVU_LANES[NVU_LANE_W:0] - {1'b0, lane};

  assign data_frame = payload_q;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire data_underrun = mod_underrun | (run & ~mod_ready);
  /* verilator lint_on UNUSEDSIGNAL */
  assign data_pulse = pair[{shift, 1'b0}+:WORD_BITS];
  assign data_done  = (lane_q == {NVU_LANE_W{1'b0}}) ? end_q : end_late_q;

endmodule
