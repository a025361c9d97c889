// ============================================================================
// nvu_dem_frame.v : PHR fields, payload blocks and RX buffer writes
// ============================================================================
module nvu_dem_frame (
    clk,
    rst_n,
    flush,
    start,
    vit_out_valid,
    vit_out_bit,
    vit_out_last,
    crc_init,
    crc_valid,
    crc_octet,
    crc_zero,
    rs_in_valid,
    rs_in_first,
    rs_in_k,
    rs_in_sym,
    rs_out_valid,
    rs_out_sym,
    rs_out_last,
    rs_out_fail,
    rs_out_nerr,
    phr_done,
    phr_ok,
    phr_len,
    phr_rate,
    pay_ready,
    pay_syms,
    pay_done,
    pay_err,
    rs_fixed,
    dem_buf_we,
    dem_buf_addr,
    dem_buf_wdata
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_dem_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SymW = NVU_DEM_RS_SYM_W;
  localparam integer LenW = NVU_DEM_LEN_W;
  localparam integer OctW = NVU_DEM_OCT_W;
  localparam integer DW = NVU_DEM_RS_DCNT_W;
  localparam integer BlkW = 5;
  localparam integer KW = 6;
  localparam integer PackW = 14;
  localparam [5:0] PhrBits = 6'd32;
  localparam [5:0] PhrLast = 6'd31;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire start;
  input wire vit_out_valid;
  input wire vit_out_bit;
  input wire vit_out_last;
  output reg crc_init;
  output reg crc_valid;
  output reg [7:0] crc_octet;
  input wire crc_zero;
  output reg rs_in_valid;
  output reg rs_in_first;
  output reg [KW-1:0] rs_in_k;
  output reg [SymW-1:0] rs_in_sym;
  input wire rs_out_valid;
  input wire [SymW-1:0] rs_out_sym;
  input wire rs_out_last;
  input wire rs_out_fail;
  input wire [NVU_DEM_RS_ERR_W-1:0] rs_out_nerr;
  output reg phr_done;
  output reg phr_ok;
  output reg [LenW-1:0] phr_len;
  output reg phr_rate;
  output reg pay_ready;
  output reg [NVU_DEM_SYMCNT_W-1:0] pay_syms;
  output reg pay_done;
  output reg pay_err;
  output reg [DW-1:0] rs_fixed;
  output reg dem_buf_we;
  output reg [NVU_BUF_AW-1:0] dem_buf_addr;
  output reg [NVU_APB_DW-1:0] dem_buf_wdata;

  // ==========================================================================
  // PHR bits
  // ==========================================================================
  reg in_phr_q;
  reg in_pay_q;
  reg [5:0] phr_cnt_q;
  reg [31:0] phr_bits_q;
  reg phr_check_q;
  reg phr_wait_q;

  wire phr_bit = vit_out_valid & in_phr_q;
  wire phr_take = phr_bit & (phr_cnt_q < PhrBits);
  wire phr_octet = phr_take & (phr_cnt_q[2:0] == 3'd7);

  // ==========================================================================
  // Payload sizes, from LEN over three cycles
  // ==========================================================================
  // D = ceil(8M / 6), B = ceil(D / 55), by constant reciprocals exact over the LEN range
  reg [2:0] size_step_q;
  reg [OctW-1:0] oct_total_q;
  reg [DW-1:0] d_syms_q;
  reg [BlkW-1:0] blocks_q;
  reg [KW-1:0] k_last_q;
  // Only the quotient bits of the reciprocal products are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire [14:0] d_num = {2'b00, oct_total_q, 2'b00} + 15'd2;
  wire [30:0] d_prod = {16'd0, d_num} * 31'd43691;
  wire [DW-1:0] b_num = d_syms_q + 11'd54;
  wire [21:0] b_prod = {11'd0, b_num} * 22'd1192;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [KW-1:0] b_full = ({1'b0, blocks_q} - 6'd1) * 6'd55;
  wire [NVU_DEM_SYMCNT_W-1:0] coded = ({3'b000, d_syms_q} + {6'd0, blocks_q, 3'b000}) * 6;

  // ==========================================================================
  // Payload coded bits to RS symbols
  // ==========================================================================
  reg [2:0] bit_cnt_q;
  reg [SymW-2:0] sym_bits_q;
  reg [KW:0] blk_sym_q;
  reg [BlkW-1:0] blk_left_q;
  reg blk_open_q;
  reg [KW-1:0] blk_k_q;

  wire pay_bit = vit_out_valid & in_pay_q & (|blk_left_q | blk_open_q);
  wire [SymW-1:0] sym_full = {vit_out_bit, sym_bits_q};
  wire sym_done = pay_bit & (bit_cnt_q == 3'd5);
  wire [KW-1:0] next_k = (blk_left_q == 1) ? k_last_q : NVU_DEM_RS_K[KW-1:0];

  // ==========================================================================
  // RS output to octets
  // ==========================================================================
  reg [PackW-1:0] pack_q;
  reg [3:0] pack_cnt_q;
  reg [OctW-1:0] oct_cnt_q;
  reg [DW-1:0] dsym_cnt_q;
  wire [PackW-1:0] pack_add = pack_q | ({{(PackW - SymW) {1'b0}}, rs_out_sym} << pack_cnt_q);
  wire [3:0] cnt_add = pack_cnt_q + 4'd6;
  wire sym_in = rs_out_valid & in_pay_q & (dsym_cnt_q != d_syms_q);
  wire [PackW-1:0] pack_now = sym_in ? pack_add : pack_q;
  wire [3:0] cnt_now = sym_in ? cnt_add : pack_cnt_q;
  wire oct_left = (oct_cnt_q != oct_total_q);
  wire oct_out = oct_left & (cnt_now >= 4'd8);
  wire oct_data = oct_out & (oct_cnt_q < {1'b0, phr_len});

  // Word assembly and the write port
  reg [NVU_APB_DW-1:0] word_q;
  reg word_ready_q;
  reg [NVU_APB_DW-1:0] pend_data_q;
  reg [NVU_BUF_AW-1:0] pend_addr_q;
  reg pend_q;
  reg fail_q;
  reg crc_check_q;
  reg crc_wait_q;
  wire [NVU_APB_DW-1:0] word_next = word_q | ({24'd0, pack_now[7:0]} << {oct_cnt_q[1:0], 3'b000});
  wire word_last = oct_data & ((oct_cnt_q[1:0] == 2'd3) | (oct_cnt_q == {1'b0, phr_len} - 1'b1));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_phr_q      <= 1'b0;
      in_pay_q      <= 1'b0;
      phr_cnt_q     <= 6'd0;
      phr_bits_q    <= 32'd0;
      phr_check_q   <= 1'b0;
      phr_wait_q    <= 1'b0;
      phr_done      <= 1'b0;
      phr_ok        <= 1'b0;
      phr_len       <= {LenW{1'b0}};
      phr_rate      <= 1'b0;
      size_step_q   <= 3'd0;
      oct_total_q   <= {OctW{1'b0}};
      d_syms_q      <= {DW{1'b0}};
      blocks_q      <= {BlkW{1'b0}};
      k_last_q      <= {KW{1'b0}};
      pay_ready     <= 1'b0;
      pay_syms      <= {NVU_DEM_SYMCNT_W{1'b0}};
      bit_cnt_q     <= 3'd0;
      sym_bits_q    <= {(SymW - 1) {1'b0}};
      blk_sym_q     <= {(KW + 1) {1'b0}};
      blk_left_q    <= {BlkW{1'b0}};
      blk_open_q    <= 1'b0;
      blk_k_q       <= {KW{1'b0}};
      rs_in_valid   <= 1'b0;
      rs_in_first   <= 1'b0;
      rs_in_k       <= {KW{1'b0}};
      rs_in_sym     <= {SymW{1'b0}};
      pack_q        <= {PackW{1'b0}};
      pack_cnt_q    <= 4'd0;
      oct_cnt_q     <= {OctW{1'b0}};
      dsym_cnt_q    <= {DW{1'b0}};
      word_q        <= {NVU_APB_DW{1'b0}};
      word_ready_q  <= 1'b0;
      pend_data_q   <= {NVU_APB_DW{1'b0}};
      pend_addr_q   <= {NVU_BUF_AW{1'b0}};
      pend_q        <= 1'b0;
      fail_q        <= 1'b0;
      crc_check_q   <= 1'b0;
      crc_wait_q    <= 1'b0;
      crc_init      <= 1'b0;
      crc_valid     <= 1'b0;
      crc_octet     <= 8'd0;
      pay_done      <= 1'b0;
      pay_err       <= 1'b0;
      rs_fixed      <= {DW{1'b0}};
      dem_buf_we    <= 1'b0;
      dem_buf_addr  <= {NVU_BUF_AW{1'b0}};
      dem_buf_wdata <= {NVU_APB_DW{1'b0}};
    end else if (flush | start) begin
      in_phr_q     <= start;
      in_pay_q     <= 1'b0;
      phr_cnt_q    <= 6'd0;
      phr_check_q  <= 1'b0;
      phr_wait_q   <= 1'b0;
      phr_done     <= 1'b0;
      size_step_q  <= 3'd0;
      pay_ready    <= 1'b0;
      bit_cnt_q    <= 3'd0;
      blk_left_q   <= {BlkW{1'b0}};
      blk_open_q   <= 1'b0;
      rs_in_valid  <= 1'b0;
      rs_in_first  <= 1'b0;
      pack_q       <= {PackW{1'b0}};
      pack_cnt_q   <= 4'd0;
      oct_cnt_q    <= {OctW{1'b0}};
      dsym_cnt_q   <= {DW{1'b0}};
      word_q       <= {NVU_APB_DW{1'b0}};
      word_ready_q <= 1'b0;
      pend_q       <= 1'b0;
      fail_q       <= 1'b0;
      crc_check_q  <= 1'b0;
      crc_wait_q   <= 1'b0;
      crc_init     <= start;
      crc_valid    <= 1'b0;
      pay_done     <= 1'b0;
      pay_err      <= 1'b0;
      rs_fixed     <= {DW{1'b0}};
      dem_buf_we   <= 1'b0;
    end else begin
      crc_init  <= 1'b0;
      crc_valid <= 1'b0;
      phr_done  <= 1'b0;
      pay_ready <= 1'b0;
      pay_done  <= 1'b0;

      // PHR bits, four octets through the CRC
      if (phr_take) begin
        phr_cnt_q  <= phr_cnt_q + 1'b1;
        phr_bits_q <= {vit_out_bit, phr_bits_q[31:1]};
      end
      if (phr_octet) begin
        crc_valid <= 1'b1;
        crc_octet <= {vit_out_bit, phr_bits_q[31:25]};
      end
      phr_check_q <= phr_octet & (phr_cnt_q == PhrLast);
      if (phr_check_q) phr_wait_q <= 1'b1;
      if (phr_bit & vit_out_last) in_phr_q <= 1'b0;

      // Verdict once the CRC has taken the last octet and the block has ended
      if (phr_wait_q & ~in_phr_q) begin
        phr_wait_q  <= 1'b0;
        phr_done    <= 1'b1;
        phr_ok      <= crc_zero;
        phr_len     <= phr_bits_q[LenW-1:0];
        phr_rate    <= phr_bits_q[LenW];
        oct_total_q <= {1'b0, phr_bits_q[LenW-1:0]} + 11'd2;
        size_step_q <= crc_zero ? 3'd1 : 3'd0;
      end

      // Payload sizes
      case (size_step_q)
        3'd1: begin
          d_syms_q    <= d_prod[NVU_DEM_RECIP3_SH+:DW];
          size_step_q <= 3'd2;
        end
        3'd2: begin
          blocks_q    <= b_prod[NVU_DEM_RECIP55_SH+:BlkW];
          size_step_q <= 3'd3;
        end
        3'd3: begin
          k_last_q    <= d_syms_q[KW-1:0] - b_full;
          pay_syms    <= coded + 14'd6;
          blk_left_q  <= blocks_q;
          in_pay_q    <= 1'b1;
          crc_init    <= 1'b1;
          pay_ready   <= 1'b1;
          size_step_q <= 3'd0;
        end
        default: ;
      endcase

      // Coded symbols into the RS decoder, block by block
      rs_in_valid <= 1'b0;
      rs_in_first <= 1'b0;
      if (pay_bit) begin
        bit_cnt_q  <= sym_done ? 3'd0 : bit_cnt_q + 1'b1;
        sym_bits_q <= sym_full[SymW-1:1];
      end
      if (sym_done) begin
        rs_in_valid <= 1'b1;
        rs_in_sym   <= sym_full;
        if (!blk_open_q) begin
          rs_in_first <= 1'b1;
          rs_in_k     <= next_k;
          blk_k_q     <= next_k;
          blk_open_q  <= 1'b1;
          blk_left_q  <= blk_left_q - 1'b1;
          blk_sym_q   <= {{KW{1'b0}}, 1'b1};
        end else if (blk_sym_q == {1'b0, blk_k_q} + 7'd7) begin
          blk_open_q <= 1'b0;
        end else begin
          blk_sym_q <= blk_sym_q + 1'b1;
        end
      end

      // RS status of every block
      if (rs_out_valid & in_pay_q & rs_out_last) begin
        fail_q   <= fail_q | rs_out_fail;
        rs_fixed <= rs_fixed + {{(DW - NVU_DEM_RS_ERR_W) {1'b0}}, rs_out_nerr};
      end

      // Octets
      if (sym_in) dsym_cnt_q <= dsym_cnt_q + 1'b1;
      pack_q     <= oct_out ? pack_now >> 8 : pack_now;
      pack_cnt_q <= oct_out ? cnt_now - 4'd8 : cnt_now;
      if (oct_out) begin
        oct_cnt_q <= oct_cnt_q + 1'b1;
        crc_valid <= 1'b1;
        crc_octet <= pack_now[7:0];
      end
      crc_check_q <= oct_out & (oct_cnt_q == oct_total_q - 1'b1);
      if (crc_check_q) crc_wait_q <= 1'b1;

      // Buffer words, never two writes in consecutive cycles
      word_ready_q <= word_last;
      if (oct_data) word_q <= word_last ? {NVU_APB_DW{1'b0}} : word_next;
      if (word_last) begin
        pend_data_q <= word_next;
        pend_addr_q <= oct_cnt_q[OctW-2:2];
      end
      if (word_last) pend_q <= 1'b1;
      else if (pend_q & ~dem_buf_we) pend_q <= 1'b0;
      dem_buf_we <= pend_q & ~dem_buf_we;
      if (pend_q & ~dem_buf_we) begin
        dem_buf_addr  <= pend_addr_q;
        dem_buf_wdata <= pend_data_q;
      end

      // Completion after the CRC verdict and the last write
      if (crc_wait_q & ~pend_q & ~word_ready_q & ~dem_buf_we) begin
        crc_wait_q <= 1'b0;
        in_pay_q   <= 1'b0;
        pay_done   <= 1'b1;
        pay_err    <= fail_q | ~crc_zero;
      end
    end
  end

endmodule
