// ============================================================================
// nvu_cir_res.v : result buffers, publishing and host read port
// ============================================================================
module nvu_cir_res (
    clk,
    rst_n,
    seq_abort,
    go,
    dsp_fin,
    sym_len,
    fp_done,
    host_pub_en,
    host_cir_rd,
    host_cir_addr,
    wr_v,
    wr_tap,
    wr_i,
    wr_q,
    wr_take,
    cir_host_rdata,
    cir_host_ready,
    cir_dsp_buf,
    cir_pub_valid,
    cir_pub
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_cir_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DW = NVU_CIR_W;
  localparam integer TW = NVU_TAP_W;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;
  input wire seq_abort;
  input wire go;
  input wire dsp_fin;
  input wire [TW-1:0] sym_len;
  input wire fp_done;
  input wire host_pub_en;
  input wire host_cir_rd;
  input wire [TW-1:0] host_cir_addr;

  input wire wr_v;
  input wire [TW-1:0] wr_tap;
  input wire [DW-1:0] wr_i;
  input wire [DW-1:0] wr_q;
  output wire wr_take;

  output reg [2*DW-1:0] cir_host_rdata;
  output reg cir_host_ready;
  output reg cir_dsp_buf;
  output reg cir_pub_valid;
  output reg cir_pub;

  // ==========================================================================
  // Buffer ownership
  // ==========================================================================
  reg pub_buf;
  reg [TW-1:0] pub_len;
  reg [TW-1:0] dsp_len;
  reg dsp_ready;

  wire publish = fp_done & host_pub_en & dsp_ready & ~seq_abort;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pub_buf       <= 1'b1;
      pub_len       <= {TW{1'b0}};
      dsp_len       <= {TW{1'b0}};
      dsp_ready     <= 1'b0;
      cir_dsp_buf   <= 1'b0;
      cir_pub_valid <= 1'b0;
      cir_pub       <= 1'b0;
    end else begin
      cir_pub <= publish;

      if (go) begin
        cir_dsp_buf <= ~pub_buf;
        dsp_len     <= sym_len;
      end

      if (go | seq_abort | fp_done) begin
        dsp_ready <= 1'b0;
      end else if (dsp_fin) begin
        dsp_ready <= 1'b1;
      end

      if (publish) begin
        pub_buf       <= cir_dsp_buf;
        pub_len       <= dsp_len;
        cir_pub_valid <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Host read pipeline
  // ==========================================================================
  reg hr_v;
  reg [TW-1:0] hr_tap;
  reg hr_buf;
  reg hr_zero;
  reg h2_v;
  reg h2_zero;

  wire [2*DW-1:0] ram_rdata;
  wire rd_busy = hr_v | h2_v | cir_host_ready;
  wire rd_take = host_cir_rd & ~rd_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hr_v           <= 1'b0;
      h2_v           <= 1'b0;
      cir_host_ready <= 1'b0;
    end else begin
      hr_v           <= rd_take;
      h2_v           <= hr_v;
      cir_host_ready <= h2_v;
    end
  end

  always @(posedge clk) begin
    if (rd_take) begin
      hr_tap  <= host_cir_addr;
      hr_buf  <= pub_buf;
      hr_zero <= ~cir_pub_valid | (host_cir_addr >= pub_len);
    end
    h2_zero <= hr_zero;
    if (h2_v) begin
      cir_host_rdata <= h2_zero ? {2 * DW{1'b0}} : ram_rdata;
    end
  end

  // ==========================================================================
  // Result RAM
  // ==========================================================================
  // A host read owns the port in the cycle after its request, which fixes the
  // host latency. The despreader writes in the cycles left over.
  assign wr_take = wr_v & ~hr_v;

  wire ram_en = hr_v | wr_v;
  wire [NVU_RES_AW-1:0] ram_addr = hr_v ? {hr_buf, hr_tap} : {cir_dsp_buf, wr_tap};

  nvu_ram_1p #(
      .DEPTH(NVU_RES_DEPTH),
      .WIDTH(2 * DW),
      .AW   (NVU_RES_AW)
  ) u_ram (
      .clk      (clk),
      .ram_en   (ram_en),
      .ram_we   (~hr_v),
      .ram_addr (ram_addr),
      .ram_wdata({wr_q, wr_i}),
      .ram_rdata(ram_rdata)
  );

endmodule
