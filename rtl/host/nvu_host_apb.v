// ============================================================================
// nvu_host_apb.v : APB4 slave front end and address decode
// ============================================================================
module nvu_host_apb (
    clk,
    rst_n,
    paddr,
    psel,
    penable,
    pwrite,
    pwdata,
    pstrb,
    prdata,
    pready,
    pslverr,
    busy,
    reg_rdata,
    reg_rd,
    reg_wr,
    reg_wr_addr,
    acc_blocked,
    cmd_illegal,
    win_req,
    win_err,
    win_ready,
    win_rdata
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
  input wire [NVU_APB_AW-1:0] paddr;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [NVU_APB_DW-1:0] pwdata;
  input wire [3:0] pstrb;
  output reg [NVU_APB_DW-1:0] prdata;
  output reg pready;
  output reg pslverr;
  input wire busy;
  input wire [NVU_APB_DW-1:0] reg_rdata;
  output wire reg_rd;
  output wire reg_wr;
  output wire [NVU_APB_AW-1:0] reg_wr_addr;
  output wire acc_blocked;
  output wire cmd_illegal;
  output wire win_req;
  output wire win_err;
  input wire win_ready;
  input wire [NVU_APB_DW-1:0] win_rdata;

  localparam integer REG_SPACE_BIT = 9;
  localparam integer BUF_BIT = $clog2(NVU_WIN_BUF_BYTES);
  localparam integer CIR_BIT = $clog2(NVU_WIN_CIR_BYTES) + 1;

  // ==========================================================================
  // Address decode
  // ==========================================================================
  wire [NVU_APB_AW-1:0] word_addr = {paddr[NVU_APB_AW-1:2], 2'b00};
  wire aligned = paddr[1:0] == 2'b00;
  wire full_strobe = pstrb == 4'hF;

  wire in_regs = paddr[NVU_APB_AW-1:REG_SPACE_BIT] == {(NVU_APB_AW - REG_SPACE_BIT) {1'b0}};
  wire in_tx_buf = paddr[NVU_APB_AW-1:BUF_BIT] == NVU_WIN_TX_BUF[NVU_APB_AW-1:BUF_BIT];
  wire in_rx_buf = paddr[NVU_APB_AW-1:BUF_BIT] == NVU_WIN_RX_BUF[NVU_APB_AW-1:BUF_BIT];
  wire in_cir = paddr[NVU_APB_AW-1:CIR_BIT] == NVU_WIN_CIR0[NVU_APB_AW-1:CIR_BIT];
  wire in_window = in_tx_buf | in_rx_buf | in_cir;

  wire in_tables = word_addr >= NVU_REG_STS_KEY0 && word_addr <= NVU_REG_SFD_TABLE;
  wire in_results = word_addr >= NVU_REG_RES_FRAME && word_addr <= NVU_REG_DET_STAT;

  wire both_starts = pwdata[NVU_CTRL_TX_START] & pwdata[NVU_CTRL_RX_START];
  wire [NVU_PSR_W-1:0] psr_value = pwdata[NVU_PSR_W-1:0];
  wire [NVU_M_W-1:0] m_value = pwdata[NVU_ACQ_M_LSB+:NVU_M_W];

  reg reg_mapped;
  reg reg_writable;
  reg value_bad;

  always @(*) begin
    reg_mapped   = 1'b1;
    reg_writable = 1'b0;
    value_bad    = 1'b0;
    case (word_addr)
      NVU_REG_ID, NVU_REG_VERSION, NVU_REG_STATUS, NVU_REG_SYS_TIME_LO, NVU_REG_SYS_TIME_HI: begin
        reg_writable = 1'b0;
      end
      NVU_REG_CTRL: begin
        reg_writable = 1'b1;
        value_bad    = both_starts;
      end
      NVU_REG_HOLD, NVU_REG_IRQ_PEND, NVU_REG_IRQ_EN, NVU_REG_ERR: begin
        reg_writable = 1'b1;
      end
      NVU_REG_PSR: begin
        reg_writable = 1'b1;
        value_bad    = psr_value < NVU_PSR_MIN[NVU_PSR_W-1:0] || psr_value > NVU_PSR_MAX[NVU_PSR_W-1:0];
      end
      NVU_REG_ACQ_CFG: begin
        reg_writable = 1'b1;
        value_bad    = m_value < NVU_M_MIN[NVU_M_W-1:0] || m_value > NVU_M_MAX[NVU_M_W-1:0];
      end
      NVU_REG_MODE, NVU_REG_DX_TIME_LO, NVU_REG_DX_TIME_HI, NVU_REG_ANT_DLY, NVU_REG_PTO,
      NVU_REG_SFDTO, NVU_REG_FTO, NVU_REG_NCO_INIT, NVU_REG_AGC_CFG, NVU_REG_DC_CFG,
      NVU_REG_CIR_CFG, NVU_REG_FP_CFG, NVU_REG_STS_CFG, NVU_REG_STS_FRAME, NVU_REG_TX_LEN,
      NVU_REG_CFO_CFG, NVU_REG_SFD_CFG, NVU_REG_DET_CFG: begin
        reg_writable = 1'b1;
      end
      default: begin
        reg_mapped   = in_tables | in_results;
        reg_writable = in_tables;
      end
    endcase
  end

  // Access classification
  wire is_reg = in_regs & reg_mapped;

  wire writable = is_reg ? reg_writable : in_tx_buf;
  wire access_err = ~aligned | ~(is_reg | in_window) | (pwrite & (~full_strobe | ~writable)) |
      (pwrite & is_reg & value_bad);

  // ==========================================================================
  // Transfer state
  // ==========================================================================
  // A transfer is loaded in its setup phase. One that was started during reset is loaded in its
  // first access cycle after reset and so gets one extra wait state.
  reg loaded_q;
  reg window_q;
  reg write_q;
  reg err_q;
  reg blocked_q;
  reg illegal_q;
  reg [NVU_APB_AW-1:0] addr_q;

  wire load = psel & ~loaded_q;
  wire complete = pready & psel & penable;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q  <= 1'b0;
      window_q  <= 1'b0;
      write_q   <= 1'b0;
      err_q     <= 1'b0;
      blocked_q <= 1'b0;
      illegal_q <= 1'b0;
      addr_q    <= {NVU_APB_AW{1'b0}};
    end else if (load) begin
      loaded_q  <= 1'b1;
      window_q  <= in_window;
      write_q   <= pwrite;
      err_q     <= access_err;
      blocked_q <= busy;
      illegal_q <= pwrite & in_regs & (word_addr == NVU_REG_CTRL) & both_starts;
      addr_q    <= word_addr;
    end else if (complete) begin
      loaded_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Response
  // ==========================================================================
  wire reg_load = load & ~in_window;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready  <= 1'b0;
      pslverr <= 1'b0;
      prdata  <= {NVU_APB_DW{1'b0}};
    end else if (reg_load) begin
      pready  <= 1'b1;
      pslverr <= access_err;
      prdata  <= (pwrite | access_err) ? {NVU_APB_DW{1'b0}} : reg_rdata;
    end else if (loaded_q & window_q & win_ready & ~pready) begin
      pready  <= 1'b1;
      pslverr <= err_q;
      prdata  <= win_rdata;
    end else if (complete) begin
      pready  <= 1'b0;
      pslverr <= 1'b0;
      prdata  <= {NVU_APB_DW{1'b0}};
    end
  end

  // ==========================================================================
  // Register and window strobes
  // ==========================================================================
  assign reg_rd      = reg_load & ~pwrite & ~access_err;
  assign reg_wr      = complete & ~window_q & write_q & ~err_q;
  assign reg_wr_addr = addr_q;
  assign acc_blocked = blocked_q;
  assign cmd_illegal = complete & illegal_q;
  assign win_req     = load & in_window;
  assign win_err     = access_err;

endmodule
