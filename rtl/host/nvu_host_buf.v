// ============================================================================
// nvu_host_buf.v : TX and RX buffers and CIR window
// ============================================================================
module nvu_host_buf (
    clk,
    rst_n,
    busy,
    win_req,
    win_err,
    win_write,
    win_addr,
    win_wdata,
    win_ready,
    win_rdata,
    txbuf_refused,
    tx_buf_rd,
    tx_buf_addr,
    host_tx_buf_rdata,
    dem_buf_we,
    dem_buf_addr,
    dem_buf_wdata,
    cir_pub_valid,
    host_cir_rd,
    host_cir_chain,
    host_cir_addr,
    cir_host_rdata,
    cir_host_ready
);

  // Shared constants, most of them used by other units
  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;
  input wire busy;
  input wire win_req;
  input wire win_err;
  input wire win_write;
  input wire [NVU_APB_AW-1:0] win_addr;
  input wire [NVU_APB_DW-1:0] win_wdata;
  output reg win_ready;
  output reg [NVU_APB_DW-1:0] win_rdata;
  output wire txbuf_refused;
  input wire tx_buf_rd;
  input wire [NVU_BUF_AW-1:0] tx_buf_addr;
  output wire [NVU_APB_DW-1:0] host_tx_buf_rdata;
  input wire dem_buf_we;
  input wire [NVU_BUF_AW-1:0] dem_buf_addr;
  input wire [NVU_APB_DW-1:0] dem_buf_wdata;
  input wire cir_pub_valid;
  output wire host_cir_rd;
  output reg host_cir_chain;
  output reg [NVU_TAP_W-1:0] host_cir_addr;
  input wire [NVU_CHAINS*2*NVU_CIR_W-1:0] cir_host_rdata;
  input wire [NVU_CHAINS-1:0] cir_host_ready;

  localparam integer BUF_BIT = $clog2(NVU_WIN_BUF_BYTES);
  localparam integer CIR_CHAIN_BIT = $clog2(NVU_WIN_CIR_BYTES);

  localparam [1:0] SRC_ZERO = 2'd0;
  localparam [1:0] SRC_TX = 2'd1;
  localparam [1:0] SRC_RX = 2'd2;
  localparam [1:0] SRC_CIR = 2'd3;

  // ==========================================================================
  // Request decode
  // ==========================================================================
  wire sel_tx = win_addr[NVU_APB_AW-1:BUF_BIT] == NVU_WIN_TX_BUF[NVU_APB_AW-1:BUF_BIT];
  wire sel_rx = win_addr[NVU_APB_AW-1:BUF_BIT] == NVU_WIN_RX_BUF[NVU_APB_AW-1:BUF_BIT];
  wire sel_cir = ~sel_tx & ~sel_rx;
  wire [NVU_BUF_AW-1:0] word = win_addr[NVU_BUF_AW+1:2];

  wire apb_tx_en = win_req & ~win_err & sel_tx & ~busy;
  wire apb_rx_rd = win_req & ~win_err & sel_rx;
  wire apb_cir_req = win_req & ~win_err & sel_cir;

  assign txbuf_refused = win_req & ~win_err & sel_tx & win_write & busy;

  // ==========================================================================
  // TX buffer
  // ==========================================================================
  // The host owns the port while idle and nvu_tx while busy, so the two never meet.
  wire                  tx_ram_en = apb_tx_en | tx_buf_rd;
  wire                  tx_ram_we = apb_tx_en & win_write;
  wire [NVU_BUF_AW-1:0] tx_ram_addr = apb_tx_en ? word : tx_buf_addr;
  wire [NVU_APB_DW-1:0] tx_ram_rdata;

  nvu_ram_1p #(
      .DEPTH(1 << NVU_BUF_AW),
      .WIDTH(NVU_APB_DW),
      .AW   (NVU_BUF_AW)
  ) u_tx_ram (
      .clk      (clk),
      .ram_en   (tx_ram_en),
      .ram_we   (tx_ram_we),
      .ram_addr (tx_ram_addr),
      .ram_wdata(win_wdata),
      .ram_rdata(tx_ram_rdata)
  );

  assign host_tx_buf_rdata = tx_ram_rdata;

  // ==========================================================================
  // RX buffer
  // ==========================================================================
  // A host read takes the port in its load cycle. A receiver write that meets it is parked for
  // one cycle and written first in the next free cycle, which keeps the host at one wait state.
  reg                   park_valid_q;
  reg  [NVU_BUF_AW-1:0] park_addr_q;
  reg  [NVU_APB_DW-1:0] park_data_q;

  wire                  park_write = park_valid_q & ~apb_rx_rd;
  wire                  dem_direct = dem_buf_we & ~apb_rx_rd & ~park_valid_q;
  wire                  dem_park = dem_buf_we & ~dem_direct;

  wire                  rx_ram_en = apb_rx_rd | park_write | dem_direct;
  wire                  rx_ram_we = ~apb_rx_rd;
  reg  [NVU_BUF_AW-1:0] rx_ram_addr;
  reg  [NVU_APB_DW-1:0] rx_ram_wdata;
  wire [NVU_APB_DW-1:0] rx_ram_rdata;

  always @(*) begin
    if (apb_rx_rd) begin
      rx_ram_addr  = word;
      rx_ram_wdata = dem_buf_wdata;
    end else if (park_valid_q) begin
      rx_ram_addr  = park_addr_q;
      rx_ram_wdata = park_data_q;
    end else begin
      rx_ram_addr  = dem_buf_addr;
      rx_ram_wdata = dem_buf_wdata;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_valid_q <= 1'b0;
      park_addr_q  <= {NVU_BUF_AW{1'b0}};
      park_data_q  <= {NVU_APB_DW{1'b0}};
    end else begin
      if (dem_park) begin
        park_valid_q <= 1'b1;
        park_addr_q  <= dem_buf_addr;
        park_data_q  <= dem_buf_wdata;
      end else if (park_write) begin
        park_valid_q <= 1'b0;
      end
    end
  end

  nvu_ram_1p #(
      .DEPTH(1 << NVU_BUF_AW),
      .WIDTH(NVU_APB_DW),
      .AW   (NVU_BUF_AW)
  ) u_rx_ram (
      .clk      (clk),
      .ram_en   (rx_ram_en),
      .ram_we   (rx_ram_we),
      .ram_addr (rx_ram_addr),
      .ram_wdata(rx_ram_wdata),
      .ram_rdata(rx_ram_rdata)
  );

  // ==========================================================================
  // CIR window
  // ==========================================================================
  // The read goes out in the first access cycle, and CIR_VALID is taken in that same cycle. A
  // read before any publication ends with zero after one wait state.
  reg  cir_first_q;
  reg  cir_wait_q;
  reg  cir_q_sel_q;

  wire cir_empty = cir_first_q & ~cir_pub_valid;
  wire cir_ready = (host_cir_rd | cir_wait_q) & cir_host_ready[host_cir_chain];

  assign host_cir_rd = cir_first_q & cir_pub_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cir_first_q    <= 1'b0;
      cir_wait_q     <= 1'b0;
      cir_q_sel_q    <= 1'b0;
      host_cir_chain <= 1'b0;
      host_cir_addr  <= {NVU_TAP_W{1'b0}};
    end else begin
      cir_first_q <= apb_cir_req;
      if (apb_cir_req) begin
        host_cir_chain <= win_addr[CIR_CHAIN_BIT];
        host_cir_addr  <= win_addr[NVU_TAP_W+2:3];
        cir_q_sel_q    <= win_addr[2];
      end

      if (cir_ready) begin
        cir_wait_q <= 1'b0;
      end else if (host_cir_rd) begin
        cir_wait_q <= 1'b1;
      end
    end
  end

  wire [2*NVU_CIR_W-1:0] cir_pair = cir_host_rdata[host_cir_chain*2*NVU_CIR_W+:2*NVU_CIR_W];
  wire [  NVU_CIR_W-1:0] cir_value = cir_q_sel_q ? cir_pair[NVU_CIR_W+:NVU_CIR_W] :
      cir_pair[0+:NVU_CIR_W];

  // ==========================================================================
  // Window response
  // ==========================================================================
  reg fixed_wait_q;
  reg [1:0] src_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fixed_wait_q <= 1'b0;
      src_q        <= SRC_ZERO;
    end else begin
      fixed_wait_q <= win_req & ~apb_cir_req;
      if (win_req) begin
        if (apb_tx_en & ~win_write) begin
          src_q <= SRC_TX;
        end else if (apb_rx_rd) begin
          src_q <= SRC_RX;
        end else if (apb_cir_req) begin
          src_q <= SRC_CIR;
        end else begin
          src_q <= SRC_ZERO;
        end
      end
    end
  end

  always @(*) begin
    win_ready = fixed_wait_q | cir_empty | cir_ready;
    case (src_q)
      SRC_TX:  win_rdata = tx_ram_rdata;
      SRC_RX:  win_rdata = rx_ram_rdata;
      SRC_CIR: begin
        if (cir_empty) begin
          win_rdata = {NVU_APB_DW{1'b0}};
        end else begin
          win_rdata = {{(NVU_APB_DW - NVU_CIR_W) {cir_value[NVU_CIR_W-1]}}, cir_value};
        end
      end
      default: win_rdata = {NVU_APB_DW{1'b0}};
    endcase
  end

endmodule
