// ============================================================================
// nvu_tx_mod.v : convolutional code, scrambler and BPM-BPSK symbols
// ============================================================================
module nvu_tx_mod (
    clk,
    rst_n,
    mod_clear,
    mod_seed,
    cfg_prf,
    cfg_rate,
    bit_avail,
    bit_data,
    src_done,
    bit_pop,
    mod_run,
    mod_word,
    mod_last,
    mod_ready,
    mod_underrun
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_code_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;
  input wire mod_clear;
  input wire [NVU_SCR_W-1:0] mod_seed;
  input wire cfg_prf;
  input wire cfg_rate;
  input wire bit_avail;
  input wire bit_data;
  input wire src_done;
  output wire bit_pop;
  input wire mod_run;
  output wire [NVU_LANES*NVU_PULSE_W-1:0] mod_word;
  output wire mod_last;
  output wire mod_ready;
  output wire mod_underrun;

  localparam integer PHR_CNT_W = 6;
  localparam integer CHIP_IDX_W = 4;
  localparam integer OFS_W = 6;
  localparam integer WORD_W = 3;
  localparam integer NCPB_W = 5;
  localparam integer EXT_W = NVU_SCR_W + NVU_CHIPS_MAX;

  // ==========================================================================
  // Symbol state
  // ==========================================================================
  reg loaded_q;
  reg [PHR_CNT_W-1:0] phr_cnt_q;
  reg [NVU_CONV_MEM-1:0] conv_q;
  reg [NVU_SCR_W-1:0] scr_q;
  reg short_q;
  reg [OFS_W-1:0] burst_q;
  reg [NCPB_W-1:0] ncpb_q;
  reg [NVU_CHIPS_MAX-1:0] chips_q;
  reg [WORD_W-1:0] word_q;

  wire last_word = (word_q == (short_q ? 3'd1 : 3'd7));
  wire sym_end = loaded_q & mod_run & last_word;
  wire load = bit_avail & (~loaded_q | sym_end);

  assign bit_pop      = load;
  assign mod_ready    = loaded_q;
  assign mod_last     = loaded_q & last_word & ~bit_avail & src_done;
  assign mod_underrun = sym_end & ~bit_avail & ~src_done;

  // ==========================================================================
  // Next symbol
  // ==========================================================================
  // Rate and burst geometry
  wire in_phr = (phr_cnt_q < NVU_PHR_SYMS[PHR_CNT_W-1:0]);
  wire next_short = ~in_phr & cfg_rate;
  reg [NCPB_W-1:0] next_ncpb;

  always @(*) begin
    case ({
      cfg_prf, next_short
    })
      2'b00:   next_ncpb = 5'd8;
      2'b01:   next_ncpb = 5'd2;
      2'b10:   next_ncpb = 5'd16;
      default: next_ncpb = 5'd4;
    endcase
  end

  // Scrambler bits z_q .. z_q+15, with ext[i] = z_(q-15+i)
  reg [EXT_W-1:0] ext;
  integer m;

  always @(*) begin
    ext = {{NVU_CHIPS_MAX{1'b0}}, scr_q};
    for (m = 0; m < NVU_CHIPS_MAX; m = m + 1) begin
      ext[m+NVU_SCR_W] = ext[m+1] ^ ext[m];
    end
  end

  wire [NVU_CHIPS_MAX-1:0] z_next = ext[NVU_SCR_W+:NVU_CHIPS_MAX];
  reg [NVU_SCR_W-1:0] scr_next;

  always @(*) begin
    case (next_ncpb)
      5'd2:    scr_next = ext[2+:NVU_SCR_W];
      5'd4:    scr_next = ext[4+:NVU_SCR_W];
      5'd8:    scr_next = ext[8+:NVU_SCR_W];
      default: scr_next = ext[16+:NVU_SCR_W];
    endcase
  end

  // Convolutional code, conv_q[i] holds u_(k-1-i)
  wire b_pos = bit_data ^ conv_q[1] ^ conv_q[2] ^ conv_q[4] ^ conv_q[5];
  wire b_pol = bit_data ^ conv_q[0] ^ conv_q[1] ^ conv_q[2] ^ conv_q[5];

  // Burst start, position half plus hop
  wire hop = ~cfg_prf & z_next[0];
  wire [OFS_W-1:0] half_ofs = b_pos ? (next_short ? 6'd8 : 6'd32) : 6'd0;
  wire [OFS_W-1:0] hop_ofs = hop ? {1'b0, next_ncpb} : 6'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q  <= 1'b0;
      phr_cnt_q <= {PHR_CNT_W{1'b0}};
      conv_q    <= {NVU_CONV_MEM{1'b0}};
      scr_q     <= {NVU_SCR_W{1'b0}};
      short_q   <= 1'b0;
      burst_q   <= {OFS_W{1'b0}};
      ncpb_q    <= {NCPB_W{1'b0}};
      chips_q   <= {NVU_CHIPS_MAX{1'b0}};
      word_q    <= {WORD_W{1'b0}};
    end else if (mod_clear) begin
      loaded_q  <= 1'b0;
      phr_cnt_q <= {PHR_CNT_W{1'b0}};
      conv_q    <= {NVU_CONV_MEM{1'b0}};
      scr_q     <= mod_seed;
      word_q    <= {WORD_W{1'b0}};
    end else begin
      if (load) begin
        loaded_q <= 1'b1;
        conv_q   <= {conv_q[NVU_CONV_MEM-2:0], bit_data};
        scr_q    <= scr_next;
        short_q  <= next_short;
        burst_q  <= half_ofs + hop_ofs;
        ncpb_q   <= next_ncpb;
        chips_q  <= z_next ^ {NVU_CHIPS_MAX{b_pol}};
        if (in_phr) begin
          phr_cnt_q <= phr_cnt_q + 1'b1;
        end
      end else if (sym_end) begin
        loaded_q <= 1'b0;
      end

      if (loaded_q & mod_run) begin
        word_q <= last_word ? {WORD_W{1'b0}} : word_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Word of eight samples
  // ==========================================================================
  genvar lane;
  generate
    for (lane = 0; lane < NVU_LANES; lane = lane + 1) begin : g_lane
      localparam [NVU_LANE_W-1:0] LANE_IDX = lane;

      wire [OFS_W-1:0] offset = {word_q, LANE_IDX};
      wire [OFS_W-1:0] chip = offset - burst_q;
      wire in_burst = (offset >= burst_q) && (chip < {1'b0, ncpb_q});
      wire sign = chips_q[chip[CHIP_IDX_W-1:0]];

      assign mod_word[lane*NVU_PULSE_W+:NVU_PULSE_W] =
          (loaded_q & in_burst) ? {sign, 1'b1} : NVU_TERN_ZERO;
    end
  endgenerate

endmodule
