// ============================================================================
// nvu_sts_ks.v : AES counter-mode keystream and bit FIFO
// ============================================================================
module nvu_sts_ks (
    clk,
    rst_n,
    ks_stop,
    ks_restart,
    ks_enable,
    ks_key,
    ks_iv,
    ks_frame,
    ks_take,
    ks_bits,
    ks_count,
    ks_underrun,
    ks_busy
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_sts_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire ks_stop;
  input wire ks_restart;
  input wire ks_enable;
  input wire [NVU_STS_BLOCK_W-1:0] ks_key;
  input wire [NVU_STS_BLOCK_W-1:0] ks_iv;
  input wire [31:0] ks_frame;
  input wire [1:0] ks_take;
  output reg [2:0] ks_bits;
  output wire [NVU_STS_KS_CNT_W:0] ks_count;
  output wire ks_underrun;
  output wire ks_busy;

  localparam [NVU_STS_KS_CNT_W-1:0] FULL_BLOCK = NVU_STS_BLOCK_W[NVU_STS_KS_CNT_W-1:0];

  // ==========================================================================
  // Counter blocks
  // ==========================================================================
  // The 128-bit counter is added 32 bits per cycle, V_0 = IV + F x 2^32 after a restart and
  // V_b + 1 after every block start. It rotates by one word per cycle, so the adder always
  // sees bits [31:0], and four cycles bring it back into place behind the AES rounds.
  reg run_q;
  reg [NVU_STS_BLOCK_W-1:0] counter_q;
  reg [1:0] chunk_q;
  reg adding_q;
  reg loading_q;
  reg carry_q;
  reg out_held_q;

  wire aes_busy;
  wire aes_done;
  wire [NVU_STS_BLOCK_W-1:0] aes_out;
  wire out_valid = aes_done | out_held_q;
  wire out_take;
  wire flush = ks_stop | ks_restart;
  wire aes_start = run_q & ~flush & ~adding_q & ~aes_busy & (~out_valid | out_take);

  wire [31:0] chunk_in = counter_q[31:0];
  wire [31:0] addend = (loading_q && chunk_q == 2'd1) ? ks_frame :
                       (!loading_q && chunk_q == 2'd0) ? 32'd1 : 32'd0;
  wire [32:0] chunk_sum = {1'b0, chunk_in} + {1'b0, addend} + {32'd0, carry_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q      <= 1'b0;
      counter_q  <= {NVU_STS_BLOCK_W{1'b0}};
      chunk_q    <= 2'd0;
      adding_q   <= 1'b0;
      loading_q  <= 1'b0;
      carry_q    <= 1'b0;
      out_held_q <= 1'b0;
    end else if (flush) begin
      run_q      <= ks_restart & ~ks_stop & ks_enable;
      counter_q  <= ks_iv;
      chunk_q    <= 2'd0;
      adding_q   <= ks_restart & ~ks_stop & ks_enable;
      loading_q  <= 1'b1;
      carry_q    <= 1'b0;
      out_held_q <= 1'b0;
    end else begin
      out_held_q <= out_valid & ~out_take;
      if (adding_q) begin
        counter_q <= {chunk_sum[31:0], counter_q[NVU_STS_BLOCK_W-1:32]};
        carry_q   <= chunk_sum[32];
        chunk_q   <= chunk_q + 1'b1;
        if (chunk_q == 2'd3) adding_q <= 1'b0;
      end else if (aes_start) begin
        adding_q  <= 1'b1;
        loading_q <= 1'b0;
        chunk_q   <= 2'd0;
        carry_q   <= 1'b0;
      end
    end
  end

  nvu_sts_aes u_aes (
      .clk      (clk),
      .rst_n    (rst_n),
      .aes_stop (flush),
      .aes_start(aes_start),
      .aes_key  (ks_key),
      .aes_block(counter_q),
      .aes_busy (aes_busy),
      .aes_done (aes_done),
      .aes_out  (aes_out)
  );

  // ==========================================================================
  // Bit FIFO
  // ==========================================================================
  // The head block shifts out from bit 127 and the tail block waits behind it.
  reg [NVU_STS_BLOCK_W-1:0] head_q;
  reg [NVU_STS_KS_CNT_W-1:0] head_cnt_q;
  reg [NVU_STS_BLOCK_W-1:0] tail_q;
  reg tail_full_q;

  wire [NVU_STS_KS_CNT_W-1:0] take_ext = {{(NVU_STS_KS_CNT_W - 2) {1'b0}}, ks_take};
  wire [NVU_STS_KS_CNT_W-1:0] spill = take_ext - head_cnt_q;
  wire from_head = (take_ext <= head_cnt_q);

  assign ks_count = {1'b0, head_cnt_q} + (tail_full_q ? {1'b0, FULL_BLOCK} : {(NVU_STS_KS_CNT_W + 1) {1'b0}});
  assign ks_underrun = ({1'b0, take_ext} > ks_count);

  // Pop
  reg [NVU_STS_BLOCK_W-1:0] head_pop;
  reg [NVU_STS_KS_CNT_W-1:0] head_cnt_pop;
  reg tail_full_pop;

  always @(*) begin
    if (from_head) begin
      head_pop      = head_q << ks_take;
      head_cnt_pop  = head_cnt_q - take_ext;
      tail_full_pop = tail_full_q;
    end else begin
      head_pop      = tail_q << spill[1:0];
      head_cnt_pop  = tail_full_q ? FULL_BLOCK - spill : {NVU_STS_KS_CNT_W{1'b0}};
      tail_full_pop = 1'b0;
    end
  end

  // Refill, tail into an empty head, then the core into the free place
  wire head_empty = (head_cnt_pop == {NVU_STS_KS_CNT_W{1'b0}});
  wire move_tail = head_empty & tail_full_pop;
  wire tail_free = ~tail_full_pop | move_tail;

  assign out_take = out_valid & tail_free;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q      <= {NVU_STS_BLOCK_W{1'b0}};
      head_cnt_q  <= {NVU_STS_KS_CNT_W{1'b0}};
      tail_q      <= {NVU_STS_BLOCK_W{1'b0}};
      tail_full_q <= 1'b0;
    end else if (flush) begin
      head_cnt_q  <= {NVU_STS_KS_CNT_W{1'b0}};
      tail_full_q <= 1'b0;
    end else begin
      if (move_tail) begin
        head_q     <= tail_q;
        head_cnt_q <= FULL_BLOCK;
      end else if (head_empty && out_take) begin
        head_q     <= aes_out;
        head_cnt_q <= FULL_BLOCK;
      end else begin
        head_q     <= head_pop;
        head_cnt_q <= head_cnt_pop;
      end

      if (out_take && !(head_empty && !move_tail)) begin
        tail_q      <= aes_out;
        tail_full_q <= 1'b1;
      end else begin
        tail_full_q <= tail_full_pop & ~move_tail;
      end
    end
  end

  // Next three bits in order
  always @(*) begin
    case (head_cnt_q)
      8'd0:    ks_bits = {tail_q[125], tail_q[126], tail_q[127]};
      8'd1:    ks_bits = {tail_q[126], tail_q[127], head_q[127]};
      8'd2:    ks_bits = {tail_q[127], head_q[126], head_q[127]};
      default: ks_bits = {head_q[125], head_q[126], head_q[127]};
    endcase
  end

  assign ks_busy = run_q | (ks_count != {(NVU_STS_KS_CNT_W + 1) {1'b0}});

endmodule
