// ============================================================================
// nvu_sts_aes.v : iterative AES-128 encryption core
// ============================================================================
module nvu_sts_aes (
    clk,
    rst_n,
    aes_stop,
    aes_start,
    aes_key,
    aes_block,
    aes_busy,
    aes_done,
    aes_out
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_sts_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire aes_stop;
  input wire aes_start;
  input wire [NVU_STS_BLOCK_W-1:0] aes_key;
  input wire [NVU_STS_BLOCK_W-1:0] aes_block;
  output wire aes_busy;
  output reg aes_done;
  output wire [NVU_STS_BLOCK_W-1:0] aes_out;

  // ==========================================================================
  // Field arithmetic
  // ==========================================================================
  function automatic [7:0] xtime;
    input [7:0] value;
    begin
      xtime = {value[6:0], 1'b0} ^ (value[7] ? 8'h1B : 8'h00);
    end
  endfunction

  // ==========================================================================
  // Round state
  // ==========================================================================
  reg [NVU_STS_BLOCK_W-1:0] state_q;
  reg [NVU_STS_BLOCK_W-1:0] round_key_q;
  reg [7:0] rcon_q;
  reg [NVU_STS_ROUND_W-1:0] round_q;
  reg busy_q;

  wire last_round = (round_q == NVU_STS_ROUNDS[NVU_STS_ROUND_W-1:0]);

  // ==========================================================================
  // Key expansion, one round key per cycle
  // ==========================================================================
  wire [31:0] key_word0 = round_key_q[127:96];
  wire [31:0] key_word1 = round_key_q[95:64];
  wire [31:0] key_word2 = round_key_q[63:32];
  wire [31:0] key_word3 = round_key_q[31:0];
  wire [31:0] key_rot = {key_word3[23:0], key_word3[31:24]};
  wire [31:0] key_sub;

  genvar kbyte;
  generate
    for (kbyte = 0; kbyte < 4; kbyte = kbyte + 1) begin : g_key_sbox
      nvu_sts_sbox u_sbox (
          .sbox_in (key_rot[kbyte*8+:8]),
          .sbox_out(key_sub[kbyte*8+:8])
      );
    end
  endgenerate

  wire [31:0] next_word0 = key_word0 ^ key_sub ^ {rcon_q, 24'h000000};
  wire [31:0] next_word1 = key_word1 ^ next_word0;
  wire [31:0] next_word2 = key_word2 ^ next_word1;
  wire [31:0] next_word3 = key_word3 ^ next_word2;
  wire [NVU_STS_BLOCK_W-1:0] next_key = {next_word0, next_word1, next_word2, next_word3};

  // ==========================================================================
  // Round function
  // ==========================================================================
  // Byte i of the block sits in bits [127-8i -: 8], row i mod 4 of column i div 4.
  wire [NVU_STS_BLOCK_W-1:0] sub_bytes;
  wire [NVU_STS_BLOCK_W-1:0] shift_rows;
  wire [NVU_STS_BLOCK_W-1:0] mix_columns;

  genvar sbyte;
  generate
    for (sbyte = 0; sbyte < 16; sbyte = sbyte + 1) begin : g_round_sbox
      localparam integer ROW = sbyte % 4;
      localparam integer COL = sbyte / 4;
      localparam integer SRC = 4 * ((COL + ROW) % 4) + ROW;

      nvu_sts_sbox u_sbox (
          .sbox_in (state_q[127-8*sbyte-:8]),
          .sbox_out(sub_bytes[127-8*sbyte-:8])
      );

      assign shift_rows[127-8*sbyte-:8] = sub_bytes[127-8*SRC-:8];
    end
  endgenerate

  genvar col;
  generate
    for (col = 0; col < 4; col = col + 1) begin : g_mix
      wire [7:0] b0 = shift_rows[127-32*col-:8];
      wire [7:0] b1 = shift_rows[119-32*col-:8];
      wire [7:0] b2 = shift_rows[111-32*col-:8];
      wire [7:0] b3 = shift_rows[103-32*col-:8];

      assign mix_columns[127-32*col-:8] = xtime(b0) ^ xtime(b1) ^ b1 ^ b2 ^ b3;
      assign mix_columns[119-32*col-:8] = b0 ^ xtime(b1) ^ xtime(b2) ^ b2 ^ b3;
      assign mix_columns[111-32*col-:8] = b0 ^ b1 ^ xtime(b2) ^ xtime(b3) ^ b3;
      assign mix_columns[103-32*col-:8] = xtime(b0) ^ b0 ^ b1 ^ b2 ^ xtime(b3);
    end
  endgenerate

  wire [NVU_STS_BLOCK_W-1:0] round_out = (last_round ? shift_rows : mix_columns) ^ next_key;

  // ==========================================================================
  // Sequencing
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= {NVU_STS_BLOCK_W{1'b0}};
      round_key_q <= {NVU_STS_BLOCK_W{1'b0}};
      rcon_q      <= 8'h01;
      round_q     <= {NVU_STS_ROUND_W{1'b0}};
      busy_q      <= 1'b0;
      aes_done    <= 1'b0;
    end else begin
      aes_done <= 1'b0;
      if (aes_stop) begin
        busy_q <= 1'b0;
      end else if (aes_start && !busy_q) begin
        state_q     <= aes_block ^ aes_key;
        round_key_q <= aes_key;
        rcon_q      <= 8'h01;
        round_q     <= {{(NVU_STS_ROUND_W - 1) {1'b0}}, 1'b1};
        busy_q      <= 1'b1;
      end else if (busy_q) begin
        state_q     <= round_out;
        round_key_q <= next_key;
        rcon_q      <= xtime(rcon_q);
        round_q     <= round_q + 1'b1;
        if (last_round) begin
          busy_q   <= 1'b0;
          aes_done <= 1'b1;
        end
      end
    end
  end

  assign aes_busy = busy_q;
  assign aes_out  = state_q;

endmodule
