// ============================================================================
// nvu_tx.v : transmit pulse generator
// ============================================================================
module nvu_tx (
    clk,
    rst_n,
    seq_tx_start,
    seq_tx_lane,
    seq_abort,
    seq_phase,
    cfg_prf,
    cfg_code_len,
    cfg_sfd_len,
    cfg_psr,
    cfg_sts_segs,
    cfg_payload,
    cfg_rate,
    cfg_tx_len,
    host_code,
    host_sfd_tbl,
    sts_tx_bit,
    sts_tx_valid,
    host_tx_buf_rdata,
    tx_pulse,
    tx_busy,
    tx_done,
    tx_buf_rd,
    tx_buf_addr,
    tx_sts_req
);

  // Shared headers hold localparams for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_regs.vh"
  `include "nvu_tx_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;

  // Sequencer
  input wire seq_tx_start;
  input wire [NVU_LANE_W-1:0] seq_tx_lane;
  input wire seq_abort;
  /* verilator lint_off UNUSEDSIGNAL */
  // Phase and keystream serve the STS part
  input wire [NVU_PHASE_W-1:0] seq_phase;

  // Active configuration
  input wire cfg_prf;
  input wire cfg_code_len;
  input wire cfg_sfd_len;
  input wire [NVU_PSR_W-1:0] cfg_psr;
  input wire [NVU_STSSEG_W-1:0] cfg_sts_segs;
  input wire cfg_payload;
  input wire cfg_rate;
  input wire [NVU_TX_LEN_W-1:0] cfg_tx_len;
  input wire [NVU_CODE_W-1:0] host_code;
  input wire [NVU_SFD_TBL_W-1:0] host_sfd_tbl;

  // Keystream and TX buffer
  input wire sts_tx_bit;
  input wire sts_tx_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [NVU_APB_DW-1:0] host_tx_buf_rdata;

  // Pulse port and status
  output wire [NVU_LANES*NVU_PULSE_W-1:0] tx_pulse;
  output wire tx_busy;
  output wire tx_done;
  output wire tx_buf_rd;
  output wire [NVU_BUF_AW-1:0] tx_buf_addr;
  output wire tx_sts_req;

  // ==========================================================================
  // Frame control
  // ==========================================================================
  localparam [NVU_SYM_W-1:0] LANE_STEP = NVU_LANES[NVU_SYM_W-1:0];

  reg [NVU_TX_ST_W-1:0] state_q;
  reg [NVU_PSR_W-1:0] sym_q;
  reg [NVU_PSR_W-1:0] psr_q;
  reg [NVU_PSR_W-1:0] shr_len_q;
  reg spread4_q;
  reg [NVU_SYM_W-1:0] wrap_at_q;
  reg [NVU_SYM_W-1:0] wrap_step_q;
  reg [NVU_PULSE_W-1:0] factor_cur_q;
  reg [NVU_PULSE_W-1:0] factor_next_q;
  reg [NVU_TX_TAIL_W-1:0] tail_q;
  reg [NVU_LANES*NVU_PULSE_W-1:0] tx_pulse_q;

  wire start_ok;
  wire start_lane0;
  wire in_shr;
  wire [NVU_LANES-1:0] lane_wrap;
  wire [NVU_LANES*NVU_PULSE_W-1:0] pulse_next;
  wire [NVU_LANES*NVU_PULSE_W-1:0] data_pulse;
  wire data_frame;
  wire data_done;

  assign start_ok = seq_tx_start & ~seq_abort & (state_q == NVU_TX_ST_IDLE);
  assign start_lane0 = (seq_tx_lane == {NVU_LANE_W{1'b0}});
  assign in_shr = (state_q == NVU_TX_ST_SHR);

  // Mode lengths
  reg [NVU_SYM_W-1:0] sym_len;
  reg [NVU_TX_TAIL_W-1:0] tail_len;
  wire [NVU_PSR_W-1:0] sfd_len;

  always @(*) begin
    case ({
      cfg_prf, cfg_code_len
    })
      2'b00:   sym_len = NVU_TX_N_C31_L4;
      2'b01:   sym_len = NVU_TX_N_C127_L4;
      2'b10:   sym_len = NVU_TX_N_C31_L2;
      default: sym_len = NVU_TX_N_C127_L2;
    endcase
  end

  always @(*) begin
    case (cfg_sts_segs)
      NVU_STS_NONE: tail_len = {NVU_TX_TAIL_W{1'b0}};
      NVU_STS_ONE:  tail_len = NVU_TX_TAIL_ONE[NVU_TX_TAIL_W-1:0];
      NVU_STS_TWO:  tail_len = NVU_TX_TAIL_TWO[NVU_TX_TAIL_W-1:0];
      default:      tail_len = NVU_TX_TAIL_FOUR[NVU_TX_TAIL_W-1:0];
    endcase
  end

  assign sfd_len = cfg_sfd_len ? NVU_TX_SFD_LONG : NVU_TX_SFD_SHORT;

  // Factor of the symbol after lane 0
  // sym_q counts lane 0 symbols from one, so it is also the index of the next symbol.
  wire [NVU_TX_SFD_IDX_W-1:0] sfd_index;
  wire [NVU_PULSE_W-1:0] sfd_elem;
  wire [NVU_PULSE_W-1:0] factor_of_next;

  assign sfd_index = sym_q[NVU_TX_SFD_IDX_W-1:0] - psr_q[NVU_TX_SFD_IDX_W-1:0];
  assign sfd_elem = host_sfd_tbl[{sfd_index, 1'b0}+:NVU_PULSE_W];
  assign factor_of_next = (sym_q < psr_q) ? NVU_TERN_POS :
                          (sym_q < shr_len_q) ? sfd_elem : NVU_TERN_ZERO;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= NVU_TX_ST_IDLE;
      sym_q         <= {NVU_PSR_W{1'b0}};
      psr_q         <= {NVU_PSR_W{1'b0}};
      shr_len_q     <= {NVU_PSR_W{1'b0}};
      spread4_q     <= 1'b0;
      wrap_at_q     <= {NVU_SYM_W{1'b0}};
      wrap_step_q   <= {NVU_SYM_W{1'b0}};
      factor_cur_q  <= NVU_TERN_ZERO;
      factor_next_q <= NVU_TERN_ZERO;
      tail_q        <= {NVU_TX_TAIL_W{1'b0}};
    end else if (seq_abort) begin
      state_q <= NVU_TX_ST_IDLE;
    end else begin
      case (state_q)
        NVU_TX_ST_IDLE: begin
          if (seq_tx_start) begin
            state_q       <= NVU_TX_ST_SHR;
            sym_q         <= {{(NVU_PSR_W - 1) {1'b0}}, start_lane0};
            psr_q         <= cfg_psr;
            shr_len_q     <= cfg_psr + sfd_len;
            spread4_q     <= ~cfg_prf;
            wrap_at_q     <= sym_len - LANE_STEP;
            wrap_step_q   <= LANE_STEP - sym_len;
            factor_cur_q  <= start_lane0 ? NVU_TERN_POS : NVU_TERN_ZERO;
            factor_next_q <= NVU_TERN_POS;
            tail_q        <= tail_len;
          end
        end

        // Preamble and SFD
        // The next-symbol factor is refreshed one cycle after lane 0 wraps. Wraps are at
        // least seven cycles apart, so it is current before any lane runs ahead again.
        NVU_TX_ST_SHR: begin
          factor_next_q <= factor_of_next;
          if (lane_wrap[0]) begin
            sym_q        <= sym_q + 1'b1;
            factor_cur_q <= factor_next_q;
            if (sym_q == shr_len_q) begin
              state_q <= NVU_TX_ST_TAIL;
            end
          end
        end

        // Silent STS part, then PHR and payload when the frame has them
        NVU_TX_ST_TAIL: begin
          if (tail_q == {NVU_TX_TAIL_W{1'b0}}) begin
            if (~data_frame | data_done) begin
              state_q <= NVU_TX_ST_DONE;
            end
          end else begin
            tail_q <= tail_q - 1'b1;
          end
        end

        default: begin
          state_q <= NVU_TX_ST_IDLE;
        end
      endcase
    end
  end

  // ==========================================================================
  // Lane positions and pulses
  // ==========================================================================
  // Lanes ahead of the first sample in the start cycle
  wire [NVU_LANES-1:0] lane_first;
  wire [NVU_LANES-1:0] lanes_before;

  assign lane_first   = {{(NVU_LANES - 1) {1'b0}}, 1'b1} << seq_tx_lane;
  assign lanes_before = lane_first - 1'b1;

  genvar lane;
  generate
    for (lane = 0; lane < NVU_LANES; lane = lane + 1) begin : g_lane
      localparam [NVU_SYM_W-1:0] LANE_OFS = lane;

      reg [NVU_SYM_W-1:0] pos_q;
      reg ahead_q;

      // Start position, lanes before the first sample sit at the end of symbol -1
      wire before_start;
      wire [NVU_SYM_W-1:0] start_pos;

      assign before_start = lanes_before[lane];
      assign start_pos = (before_start ? sym_len : {NVU_SYM_W{1'b0}}) + LANE_OFS -
          {{(NVU_SYM_W - NVU_LANE_W) {1'b0}}, seq_tx_lane};

      // Advance by eight, wrap at N
      assign lane_wrap[lane] = (pos_q >= wrap_at_q);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pos_q   <= {NVU_SYM_W{1'b0}};
          ahead_q <= 1'b0;
        end else if (start_ok) begin
          pos_q   <= start_pos;
          ahead_q <= ~start_lane0 & ~before_start;
        end else if (in_shr) begin
          pos_q   <= pos_q + (lane_wrap[lane] ? wrap_step_q : LANE_STEP);
          ahead_q <= (ahead_q | lane_wrap[lane]) & ~lane_wrap[0];
        end
      end

      // Code element and sign
      wire [NVU_TX_ELEM_W-1:0] elem_index;
      wire on_elem;
      wire [NVU_PULSE_W-1:0] code_elem;
      wire [NVU_PULSE_W-1:0] factor;
      wire fire;

      assign elem_index = spread4_q ? pos_q[NVU_SYM_W-1:2] : pos_q[NVU_SYM_W-2:1];
      assign on_elem = spread4_q ? (pos_q[1:0] == 2'b00) : ~pos_q[0];
      assign code_elem = host_code[{elem_index, 1'b0}+:NVU_PULSE_W];
      assign factor = ahead_q ? factor_next_q : factor_cur_q;

      // Bit 0 is set only for +1 and -1, so 2'b10 counts as zero on both inputs
      assign fire = in_shr & on_elem & code_elem[0] & factor[0];
      assign pulse_next[lane*NVU_PULSE_W+:NVU_PULSE_W] =
          fire ? {code_elem[1] ^ factor[1], 1'b1} : NVU_TERN_ZERO;
    end
  endgenerate

  // Registered pulse port
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_pulse_q <= {(NVU_LANES * NVU_PULSE_W) {1'b0}};
    end else if (seq_abort) begin
      tx_pulse_q <= {(NVU_LANES * NVU_PULSE_W) {1'b0}};
    end else begin
      tx_pulse_q <= pulse_next | data_pulse;
    end
  end

  // ==========================================================================
  // PHR and payload
  // ==========================================================================
  // The RMARKER falls in the word that carries the end of the last SFD symbol. Both are
  // taken from the next lane 0 position and registered, so the data path starts from flops.
  wire [NVU_SYM_W-1:0] pos0_next = g_lane[0].pos_q + (lane_wrap[0] ? wrap_step_q : LANE_STEP);
  wire [NVU_PSR_W-1:0] sym_next = sym_q + {{(NVU_PSR_W - 1) {1'b0}}, lane_wrap[0]};
  reg shr_end;
  reg [NVU_LANE_W-1:0] rmarker_lane;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shr_end      <= 1'b0;
      rmarker_lane <= {NVU_LANE_W{1'b0}};
    end else begin
      shr_end      <= in_shr & ~seq_abort & (pos0_next >= wrap_at_q) & (sym_next == shr_len_q);
      rmarker_lane <= sym_len[NVU_LANE_W-1:0] - pos0_next[NVU_LANE_W-1:0];
    end
  end

  nvu_tx_data u_data (
      .clk              (clk),
      .rst_n            (rst_n),
      .data_start       (start_ok),
      .seq_abort        (seq_abort),
      .cfg_prf          (cfg_prf),
      .cfg_rate         (cfg_rate),
      .cfg_payload      (cfg_payload),
      .cfg_tx_len       (cfg_tx_len),
      .cfg_sts_segs     (cfg_sts_segs),
      .host_code        (host_code),
      .shr_end          (shr_end),
      .rmarker_lane     (rmarker_lane),
      .host_tx_buf_rdata(host_tx_buf_rdata),
      .tx_buf_rd        (tx_buf_rd),
      .tx_buf_addr      (tx_buf_addr),
      .data_pulse       (data_pulse),
      .data_frame       (data_frame),
      .data_done        (data_done)
  );

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign tx_pulse = tx_pulse_q;
  assign tx_busy = (state_q != NVU_TX_ST_IDLE);
  // Done marks the cycle that carries the last frame sample, so the sequencer can drop
  // afe_tx_en right after it
  assign tx_done     = data_frame ? data_done :
      (state_q == NVU_TX_ST_TAIL) && (tail_q == {NVU_TX_TAIL_W{1'b0}});

  // STS pulses are not generated yet, so the keystream stays idle
  assign tx_sts_req = 1'b0;

endmodule
