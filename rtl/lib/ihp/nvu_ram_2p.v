// ============================================================================
// nvu_ram_2p.v : two-port RAM on IHP SG13G2 SRAM macros
// ============================================================================
module nvu_ram_2p #(
    parameter integer DEPTH = 128,
    parameter integer WIDTH = 48,
    parameter integer AW    = 7
) (
    input  wire             clk,
    input  wire             a_en,
    input  wire             a_we,
    input  wire [   AW-1:0] a_addr,
    input  wire [WIDTH-1:0] a_wdata,
    output wire [WIDTH-1:0] a_rdata,
    input  wire             b_en,
    input  wire             b_we,
    input  wire [   AW-1:0] b_addr,
    input  wire [WIDTH-1:0] b_wdata,
    output wire [WIDTH-1:0] b_rdata
);

  // ==========================================================================
  // Macro geometry
  // ==========================================================================
  // Width is built from 32-bit slices plus one 16- or 32-bit tail slice. Depth
  // uses the smallest macro depth that holds DEPTH, in banks of 1,024 above it.
  // The macros have no conflict handling, so the two ports must never write one
  // word in the same cycle, nor read a word that the other port writes.
  localparam integer MACRO_DEPTH = (DEPTH <= 256) ? 256 : (DEPTH <= 512) ? 512 : 1024;
  localparam integer MACRO_AW = (MACRO_DEPTH == 256) ? 8 : (MACRO_DEPTH == 512) ? 9 : 10;
  localparam integer BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam integer BANK_W = (BANKS > 1) ? AW - MACRO_AW : 1;
  localparam integer FULL_W = 32;
  localparam integer FULL_SLICES = WIDTH / FULL_W;
  localparam integer TAIL_BITS = WIDTH % FULL_W;
  localparam integer TAIL_W = (TAIL_BITS == 0) ? 0 : (TAIL_BITS <= 16) ? 16 : 32;
  localparam integer SLICES = FULL_SLICES + ((TAIL_W > 0) ? 1 : 0);
  localparam integer PAD_W = FULL_SLICES * FULL_W + TAIL_W;

  // ==========================================================================
  // Address and data
  // ==========================================================================
  wire [MACRO_AW-1:0] a_macro_addr;
  wire [MACRO_AW-1:0] b_macro_addr;
  wire [BANK_W-1:0] a_bank;
  wire [BANK_W-1:0] b_bank;
  wire [PAD_W-1:0] a_wdata_pad;
  wire [PAD_W-1:0] b_wdata_pad;
  // Pad bits of a wider tail slice are never read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BANKS*PAD_W-1:0] a_rdata_bank;
  wire [BANKS*PAD_W-1:0] b_rdata_bank;
  /* verilator lint_on UNUSEDSIGNAL */
  wire a_ren;
  wire b_ren;

  assign a_ren = ~a_we;
  assign b_ren = ~b_we;

  generate
    if (AW >= MACRO_AW) begin : g_addr_cut
      assign a_macro_addr = a_addr[MACRO_AW-1:0];
      assign b_macro_addr = b_addr[MACRO_AW-1:0];
    end else begin : g_addr_pad
      assign a_macro_addr = {{(MACRO_AW - AW) {1'b0}}, a_addr};
      assign b_macro_addr = {{(MACRO_AW - AW) {1'b0}}, b_addr};
    end

    if (PAD_W > WIDTH) begin : g_wdata_pad
      assign a_wdata_pad = {{(PAD_W - WIDTH) {1'b0}}, a_wdata};
      assign b_wdata_pad = {{(PAD_W - WIDTH) {1'b0}}, b_wdata};
    end else begin : g_wdata_full
      assign a_wdata_pad = a_wdata;
      assign b_wdata_pad = b_wdata;
    end

    // Read data follows the bank of the last read, as the macro outputs hold
    if (BANKS > 1) begin : g_banked
      reg  [BANK_W-1:0] a_rd_bank_q;
      reg  [BANK_W-1:0] b_rd_bank_q;
      /* verilator lint_off UNUSEDSIGNAL */
      wire [ PAD_W-1:0] a_rdata_sel;
      wire [ PAD_W-1:0] b_rdata_sel;
      /* verilator lint_on UNUSEDSIGNAL */

      assign a_bank = a_addr[AW-1:MACRO_AW];
      assign b_bank = b_addr[AW-1:MACRO_AW];

      always @(posedge clk) begin
        if (a_en & ~a_we) begin
          a_rd_bank_q <= a_bank;
        end
        if (b_en & ~b_we) begin
          b_rd_bank_q <= b_bank;
        end
      end

      assign a_rdata_sel = a_rdata_bank[a_rd_bank_q*PAD_W+:PAD_W];
      assign b_rdata_sel = b_rdata_bank[b_rd_bank_q*PAD_W+:PAD_W];
      assign a_rdata = a_rdata_sel[WIDTH-1:0];
      assign b_rdata = b_rdata_sel[WIDTH-1:0];
    end else begin : g_single
      assign a_bank  = 1'b0;
      assign b_bank  = 1'b0;
      assign a_rdata = a_rdata_bank[WIDTH-1:0];
      assign b_rdata = b_rdata_bank[WIDTH-1:0];
    end
  endgenerate

  // ==========================================================================
  // Macro array
  // ==========================================================================
  genvar b;
  genvar s;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      localparam [BANK_W-1:0] BANK_ID = b;

      wire a_men;
      wire b_men;

      assign a_men = a_en & (a_bank == BANK_ID);
      assign b_men = b_en & (b_bank == BANK_ID);

      for (s = 0; s < SLICES; s = s + 1) begin : g_slice
        localparam integer LSB = s * FULL_W;
        localparam integer SW = (s < FULL_SLICES) ? FULL_W : TAIL_W;

        wire [SW-1:0] a_din;
        wire [SW-1:0] b_din;
        wire [SW-1:0] a_dout;
        wire [SW-1:0] b_dout;

        assign a_din = a_wdata_pad[LSB+:SW];
        assign b_din = b_wdata_pad[LSB+:SW];
        assign a_rdata_bank[b*PAD_W+LSB+:SW] = a_dout;
        assign b_rdata_bank[b*PAD_W+LSB+:SW] = b_dout;

        if ((MACRO_DEPTH == 256) && (SW == 32)) begin : g_256x32
          RM_IHPSG13_2P_256x32_c2_bm_bist u_macro (
              .A_CLK(clk),
              .A_MEN(a_men),
              .A_WEN(a_we),
              .A_REN(a_ren),
              .A_ADDR(a_macro_addr),
              .A_DIN(a_din),
              .A_DLY(1'b1),
              .A_DOUT(a_dout),
              .A_BM({SW{1'b1}}),
              .A_BIST_CLK(1'b0),
              .A_BIST_EN(1'b0),
              .A_BIST_MEN(1'b0),
              .A_BIST_WEN(1'b0),
              .A_BIST_REN(1'b0),
              .A_BIST_ADDR({MACRO_AW{1'b0}}),
              .A_BIST_DIN({SW{1'b0}}),
              .A_BIST_BM({SW{1'b0}}),
              .B_CLK(clk),
              .B_MEN(b_men),
              .B_WEN(b_we),
              .B_REN(b_ren),
              .B_ADDR(b_macro_addr),
              .B_DIN(b_din),
              .B_DLY(1'b1),
              .B_DOUT(b_dout),
              .B_BM({SW{1'b1}}),
              .B_BIST_CLK(1'b0),
              .B_BIST_EN(1'b0),
              .B_BIST_MEN(1'b0),
              .B_BIST_WEN(1'b0),
              .B_BIST_REN(1'b0),
              .B_BIST_ADDR({MACRO_AW{1'b0}}),
              .B_BIST_DIN({SW{1'b0}}),
              .B_BIST_BM({SW{1'b0}})
          );
        end else if ((MACRO_DEPTH == 256) && (SW == 16)) begin : g_256x16
          RM_IHPSG13_2P_256x16_c2_bm_bist u_macro (
              .A_CLK(clk),
              .A_MEN(a_men),
              .A_WEN(a_we),
              .A_REN(a_ren),
              .A_ADDR(a_macro_addr),
              .A_DIN(a_din),
              .A_DLY(1'b1),
              .A_DOUT(a_dout),
              .A_BM({SW{1'b1}}),
              .A_BIST_CLK(1'b0),
              .A_BIST_EN(1'b0),
              .A_BIST_MEN(1'b0),
              .A_BIST_WEN(1'b0),
              .A_BIST_REN(1'b0),
              .A_BIST_ADDR({MACRO_AW{1'b0}}),
              .A_BIST_DIN({SW{1'b0}}),
              .A_BIST_BM({SW{1'b0}}),
              .B_CLK(clk),
              .B_MEN(b_men),
              .B_WEN(b_we),
              .B_REN(b_ren),
              .B_ADDR(b_macro_addr),
              .B_DIN(b_din),
              .B_DLY(1'b1),
              .B_DOUT(b_dout),
              .B_BM({SW{1'b1}}),
              .B_BIST_CLK(1'b0),
              .B_BIST_EN(1'b0),
              .B_BIST_MEN(1'b0),
              .B_BIST_WEN(1'b0),
              .B_BIST_REN(1'b0),
              .B_BIST_ADDR({MACRO_AW{1'b0}}),
              .B_BIST_DIN({SW{1'b0}}),
              .B_BIST_BM({SW{1'b0}})
          );
        end else if ((MACRO_DEPTH == 512) && (SW == 32)) begin : g_512x32
          RM_IHPSG13_2P_512x32_c2_bm_bist u_macro (
              .A_CLK(clk),
              .A_MEN(a_men),
              .A_WEN(a_we),
              .A_REN(a_ren),
              .A_ADDR(a_macro_addr),
              .A_DIN(a_din),
              .A_DLY(1'b1),
              .A_DOUT(a_dout),
              .A_BM({SW{1'b1}}),
              .A_BIST_CLK(1'b0),
              .A_BIST_EN(1'b0),
              .A_BIST_MEN(1'b0),
              .A_BIST_WEN(1'b0),
              .A_BIST_REN(1'b0),
              .A_BIST_ADDR({MACRO_AW{1'b0}}),
              .A_BIST_DIN({SW{1'b0}}),
              .A_BIST_BM({SW{1'b0}}),
              .B_CLK(clk),
              .B_MEN(b_men),
              .B_WEN(b_we),
              .B_REN(b_ren),
              .B_ADDR(b_macro_addr),
              .B_DIN(b_din),
              .B_DLY(1'b1),
              .B_DOUT(b_dout),
              .B_BM({SW{1'b1}}),
              .B_BIST_CLK(1'b0),
              .B_BIST_EN(1'b0),
              .B_BIST_MEN(1'b0),
              .B_BIST_WEN(1'b0),
              .B_BIST_REN(1'b0),
              .B_BIST_ADDR({MACRO_AW{1'b0}}),
              .B_BIST_DIN({SW{1'b0}}),
              .B_BIST_BM({SW{1'b0}})
          );
        end else if ((MACRO_DEPTH == 512) && (SW == 16)) begin : g_512x16
          RM_IHPSG13_2P_512x16_c2_bm_bist u_macro (
              .A_CLK(clk),
              .A_MEN(a_men),
              .A_WEN(a_we),
              .A_REN(a_ren),
              .A_ADDR(a_macro_addr),
              .A_DIN(a_din),
              .A_DLY(1'b1),
              .A_DOUT(a_dout),
              .A_BM({SW{1'b1}}),
              .A_BIST_CLK(1'b0),
              .A_BIST_EN(1'b0),
              .A_BIST_MEN(1'b0),
              .A_BIST_WEN(1'b0),
              .A_BIST_REN(1'b0),
              .A_BIST_ADDR({MACRO_AW{1'b0}}),
              .A_BIST_DIN({SW{1'b0}}),
              .A_BIST_BM({SW{1'b0}}),
              .B_CLK(clk),
              .B_MEN(b_men),
              .B_WEN(b_we),
              .B_REN(b_ren),
              .B_ADDR(b_macro_addr),
              .B_DIN(b_din),
              .B_DLY(1'b1),
              .B_DOUT(b_dout),
              .B_BM({SW{1'b1}}),
              .B_BIST_CLK(1'b0),
              .B_BIST_EN(1'b0),
              .B_BIST_MEN(1'b0),
              .B_BIST_WEN(1'b0),
              .B_BIST_REN(1'b0),
              .B_BIST_ADDR({MACRO_AW{1'b0}}),
              .B_BIST_DIN({SW{1'b0}}),
              .B_BIST_BM({SW{1'b0}})
          );
        end else if ((MACRO_DEPTH == 1024) && (SW == 32)) begin : g_1024x32
          RM_IHPSG13_2P_1024x32_c2_bm_bist u_macro (
              .A_CLK(clk),
              .A_MEN(a_men),
              .A_WEN(a_we),
              .A_REN(a_ren),
              .A_ADDR(a_macro_addr),
              .A_DIN(a_din),
              .A_DLY(1'b1),
              .A_DOUT(a_dout),
              .A_BM({SW{1'b1}}),
              .A_BIST_CLK(1'b0),
              .A_BIST_EN(1'b0),
              .A_BIST_MEN(1'b0),
              .A_BIST_WEN(1'b0),
              .A_BIST_REN(1'b0),
              .A_BIST_ADDR({MACRO_AW{1'b0}}),
              .A_BIST_DIN({SW{1'b0}}),
              .A_BIST_BM({SW{1'b0}}),
              .B_CLK(clk),
              .B_MEN(b_men),
              .B_WEN(b_we),
              .B_REN(b_ren),
              .B_ADDR(b_macro_addr),
              .B_DIN(b_din),
              .B_DLY(1'b1),
              .B_DOUT(b_dout),
              .B_BM({SW{1'b1}}),
              .B_BIST_CLK(1'b0),
              .B_BIST_EN(1'b0),
              .B_BIST_MEN(1'b0),
              .B_BIST_WEN(1'b0),
              .B_BIST_REN(1'b0),
              .B_BIST_ADDR({MACRO_AW{1'b0}}),
              .B_BIST_DIN({SW{1'b0}}),
              .B_BIST_BM({SW{1'b0}})
          );
        end else if ((MACRO_DEPTH == 1024) && (SW == 16)) begin : g_1024x16
          RM_IHPSG13_2P_1024x16_c2_bm_bist u_macro (
              .A_CLK(clk),
              .A_MEN(a_men),
              .A_WEN(a_we),
              .A_REN(a_ren),
              .A_ADDR(a_macro_addr),
              .A_DIN(a_din),
              .A_DLY(1'b1),
              .A_DOUT(a_dout),
              .A_BM({SW{1'b1}}),
              .A_BIST_CLK(1'b0),
              .A_BIST_EN(1'b0),
              .A_BIST_MEN(1'b0),
              .A_BIST_WEN(1'b0),
              .A_BIST_REN(1'b0),
              .A_BIST_ADDR({MACRO_AW{1'b0}}),
              .A_BIST_DIN({SW{1'b0}}),
              .A_BIST_BM({SW{1'b0}}),
              .B_CLK(clk),
              .B_MEN(b_men),
              .B_WEN(b_we),
              .B_REN(b_ren),
              .B_ADDR(b_macro_addr),
              .B_DIN(b_din),
              .B_DLY(1'b1),
              .B_DOUT(b_dout),
              .B_BM({SW{1'b1}}),
              .B_BIST_CLK(1'b0),
              .B_BIST_EN(1'b0),
              .B_BIST_MEN(1'b0),
              .B_BIST_WEN(1'b0),
              .B_BIST_REN(1'b0),
              .B_BIST_ADDR({MACRO_AW{1'b0}}),
              .B_BIST_DIN({SW{1'b0}}),
              .B_BIST_BM({SW{1'b0}})
          );
        end
      end
    end
  endgenerate

endmodule
