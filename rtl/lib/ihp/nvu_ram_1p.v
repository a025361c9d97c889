// ============================================================================
// nvu_ram_1p.v : single-port RAM on IHP SG13G2 SRAM macros
// ============================================================================
module nvu_ram_1p #(
    parameter integer DEPTH = 256,
    parameter integer WIDTH = 32,
    parameter integer AW    = 8
) (
    input  wire             clk,
    input  wire             ram_en,
    input  wire             ram_we,
    input  wire [   AW-1:0] ram_addr,
    input  wire [WIDTH-1:0] ram_wdata,
    output wire [WIDTH-1:0] ram_rdata
);

  // ==========================================================================
  // Macro geometry
  // ==========================================================================
  // Width is built from 32-bit slices plus one 16- or 32-bit tail slice. Depth
  // uses the smallest macro depth that holds DEPTH, in banks of 1,024 above it.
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
  wire [MACRO_AW-1:0] macro_addr;
  wire [BANK_W-1:0] bank;
  wire [PAD_W-1:0] wdata_pad;
  // Pad bits of a wider tail slice are never read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BANKS*PAD_W-1:0] rdata_bank;
  /* verilator lint_on UNUSEDSIGNAL */
  wire ren;

  assign ren = ~ram_we;

  generate
    if (AW >= MACRO_AW) begin : g_addr_cut
      assign macro_addr = ram_addr[MACRO_AW-1:0];
    end else begin : g_addr_pad
      assign macro_addr = {{(MACRO_AW - AW) {1'b0}}, ram_addr};
    end

    if (PAD_W > WIDTH) begin : g_wdata_pad
      assign wdata_pad = {{(PAD_W - WIDTH) {1'b0}}, ram_wdata};
    end else begin : g_wdata_full
      assign wdata_pad = ram_wdata;
    end

    // Read data follows the bank of the last read, as the macro outputs hold
    if (BANKS > 1) begin : g_banked
      reg  [BANK_W-1:0] rd_bank_q;
      /* verilator lint_off UNUSEDSIGNAL */
      wire [ PAD_W-1:0] rdata_sel;
      /* verilator lint_on UNUSEDSIGNAL */

      assign bank = ram_addr[AW-1:MACRO_AW];

      always @(posedge clk) begin
        if (ram_en & ~ram_we) begin
          rd_bank_q <= bank;
        end
      end

      assign rdata_sel = rdata_bank[rd_bank_q*PAD_W+:PAD_W];
      assign ram_rdata = rdata_sel[WIDTH-1:0];
    end else begin : g_single
      assign bank = 1'b0;
      assign ram_rdata = rdata_bank[WIDTH-1:0];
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

      wire men;

      assign men = ram_en & (bank == BANK_ID);

      for (s = 0; s < SLICES; s = s + 1) begin : g_slice
        localparam integer LSB = s * FULL_W;
        localparam integer SW = (s < FULL_SLICES) ? FULL_W : TAIL_W;

        wire [SW-1:0] din;
        wire [SW-1:0] dout;

        assign din = wdata_pad[LSB+:SW];
        assign rdata_bank[b*PAD_W+LSB+:SW] = dout;

        if ((MACRO_DEPTH == 256) && (SW == 32)) begin : g_256x32
          RM_IHPSG13_1P_256x32_c2_bm_bist u_macro (
              .A_CLK(clk),
              .A_MEN(men),
              .A_WEN(ram_we),
              .A_REN(ren),
              .A_ADDR(macro_addr),
              .A_DIN(din),
              .A_DLY(1'b1),
              .A_DOUT(dout),
              .A_BM({SW{1'b1}}),
              .A_BIST_CLK(1'b0),
              .A_BIST_EN(1'b0),
              .A_BIST_MEN(1'b0),
              .A_BIST_WEN(1'b0),
              .A_BIST_REN(1'b0),
              .A_BIST_ADDR({MACRO_AW{1'b0}}),
              .A_BIST_DIN({SW{1'b0}}),
              .A_BIST_BM({SW{1'b0}})
          );
        end else if ((MACRO_DEPTH == 256) && (SW == 16)) begin : g_256x16
          RM_IHPSG13_1P_256x16_c2_bm_bist u_macro (
              .A_CLK(clk),
              .A_MEN(men),
              .A_WEN(ram_we),
              .A_REN(ren),
              .A_ADDR(macro_addr),
              .A_DIN(din),
              .A_DLY(1'b1),
              .A_DOUT(dout),
              .A_BM({SW{1'b1}}),
              .A_BIST_CLK(1'b0),
              .A_BIST_EN(1'b0),
              .A_BIST_MEN(1'b0),
              .A_BIST_WEN(1'b0),
              .A_BIST_REN(1'b0),
              .A_BIST_ADDR({MACRO_AW{1'b0}}),
              .A_BIST_DIN({SW{1'b0}}),
              .A_BIST_BM({SW{1'b0}})
          );
        end else if ((MACRO_DEPTH == 512) && (SW == 32)) begin : g_512x32
          RM_IHPSG13_1P_512x32_c2_bm_bist u_macro (
              .A_CLK(clk),
              .A_MEN(men),
              .A_WEN(ram_we),
              .A_REN(ren),
              .A_ADDR(macro_addr),
              .A_DIN(din),
              .A_DLY(1'b1),
              .A_DOUT(dout),
              .A_BM({SW{1'b1}}),
              .A_BIST_CLK(1'b0),
              .A_BIST_EN(1'b0),
              .A_BIST_MEN(1'b0),
              .A_BIST_WEN(1'b0),
              .A_BIST_REN(1'b0),
              .A_BIST_ADDR({MACRO_AW{1'b0}}),
              .A_BIST_DIN({SW{1'b0}}),
              .A_BIST_BM({SW{1'b0}})
          );
        end else if ((MACRO_DEPTH == 512) && (SW == 16)) begin : g_512x16
          RM_IHPSG13_1P_512x16_c2_bm_bist u_macro (
              .A_CLK(clk),
              .A_MEN(men),
              .A_WEN(ram_we),
              .A_REN(ren),
              .A_ADDR(macro_addr),
              .A_DIN(din),
              .A_DLY(1'b1),
              .A_DOUT(dout),
              .A_BM({SW{1'b1}}),
              .A_BIST_CLK(1'b0),
              .A_BIST_EN(1'b0),
              .A_BIST_MEN(1'b0),
              .A_BIST_WEN(1'b0),
              .A_BIST_REN(1'b0),
              .A_BIST_ADDR({MACRO_AW{1'b0}}),
              .A_BIST_DIN({SW{1'b0}}),
              .A_BIST_BM({SW{1'b0}})
          );
        end else if ((MACRO_DEPTH == 1024) && (SW == 32)) begin : g_1024x32
          RM_IHPSG13_1P_1024x32_c2_bm_bist u_macro (
              .A_CLK(clk),
              .A_MEN(men),
              .A_WEN(ram_we),
              .A_REN(ren),
              .A_ADDR(macro_addr),
              .A_DIN(din),
              .A_DLY(1'b1),
              .A_DOUT(dout),
              .A_BM({SW{1'b1}}),
              .A_BIST_CLK(1'b0),
              .A_BIST_EN(1'b0),
              .A_BIST_MEN(1'b0),
              .A_BIST_WEN(1'b0),
              .A_BIST_REN(1'b0),
              .A_BIST_ADDR({MACRO_AW{1'b0}}),
              .A_BIST_DIN({SW{1'b0}}),
              .A_BIST_BM({SW{1'b0}})
          );
        end else if ((MACRO_DEPTH == 1024) && (SW == 16)) begin : g_1024x16
          RM_IHPSG13_1P_1024x16_c2_bm_bist u_macro (
              .A_CLK(clk),
              .A_MEN(men),
              .A_WEN(ram_we),
              .A_REN(ren),
              .A_ADDR(macro_addr),
              .A_DIN(din),
              .A_DLY(1'b1),
              .A_DOUT(dout),
              .A_BM({SW{1'b1}}),
              .A_BIST_CLK(1'b0),
              .A_BIST_EN(1'b0),
              .A_BIST_MEN(1'b0),
              .A_BIST_WEN(1'b0),
              .A_BIST_REN(1'b0),
              .A_BIST_ADDR({MACRO_AW{1'b0}}),
              .A_BIST_DIN({SW{1'b0}}),
              .A_BIST_BM({SW{1'b0}})
          );
        end
      end
    end
  endgenerate

endmodule
