// ============================================================================
// nvu_host_chk.sv : register file assertions, bound to nvu_host
// ============================================================================
module nvu_host_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] paddr,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic        pready,
    input logic        pslverr,
    input logic        irq,
    input logic        host_cmd_tx,
    input logic        host_cmd_rx,
    input logic        host_cmd_delayed,
    input logic        host_cmd_abort,
    input logic        host_hold,
    input logic        seq_busy,
    input logic        seq_cfg_load,
    input logic        seq_res_open,
    input logic [12:0] cfg_psr,
    input logic [39:0] cfg_dx_time,
    input logic [31:0] cfg_pto,
    input logic [31:0] cfg_fto,
    input logic [23:0] cfg_nco_init,
    input logic [ 4:0] cfg_acq_m,
    input logic [31:0] cfg_sts_frame,
    input logic [31:0] cfg_sfd,
    input logic        host_cir_rd,
    input logic        host_cir_chain,
    input logic [ 1:0] cir_host_ready,
    input logic        tx_buf_rd,
    input logic        dem_buf_we,
    input logic        reg_wr,
    input logic [15:0] reg_wr_addr,
    input logic [17:0] irq_pend,
    input logic [17:0] irq_en,
    input logic [15:0] res_num,
    input logic [15:0] drop_cnt
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Reset
  // ==========================================================================
  // Flops behind the reset synchronizer keep their power-up state until the first clock edge
  // when the synchronized reset starts low, so the reset checks begin after that edge.
  logic powered_q = 1'b0;
  always @(posedge clk) powered_q <= 1'b1;

  a_reset_ready :
  assert property (@(posedge clk) powered_q && !rst_n |-> !pready && !pslverr)
  else $error("nvu_host: transfer accepted during reset");

  a_reset_cmd :
  assert property (@(posedge clk) powered_q && !rst_n |-> !host_cmd_tx && !host_cmd_rx && !host_cmd_abort);

  // ==========================================================================
  // APB master protocol
  // ==========================================================================
  a_apb_access :
  assert property (@(posedge clk) psel && !penable |=> psel && penable)
  else $error("nvu_host: setup phase not followed by an access phase");

  wire [52:0] request = {paddr, pwrite, pwrite ? pwdata : 32'd0, pstrb};

  a_apb_stable :
  assert property (@(posedge clk) psel && !(penable && pready) |=> psel && $stable(request))
  else $error("nvu_host: APB request changed inside a transfer");

  // ==========================================================================
  // APB slave response
  // ==========================================================================
  a_ready_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable);

  a_ready_single :
  assert property (@(posedge clk) disable iff (!rst_n) pready |=> !pready);

  a_err_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);

  // Wait states by address range. Cycles in reset are not counted, and a transfer that saw reset
  // is held to the overall bound only.
  int   waits;
  logic held;

  wire  is_buffer = paddr[15:11] == NVU_WIN_TX_BUF[15:11];
  wire  is_cir = paddr[15:13] == NVU_WIN_CIR0[15:13];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held  <= psel;
      waits <= 0;
    end else if (!psel || !penable || pready) begin
      held  <= 1'b0;
      waits <= 0;
    end else begin
      waits <= waits + 1;
    end
  end

  a_wait_reg :
  assert property (@(posedge clk) disable iff (!rst_n)
      pready && !held && !is_buffer && !is_cir |-> waits == 0)
  else $error("nvu_host: register access took %0d wait states", waits);

  a_wait_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) pready && !held && is_buffer |-> waits == 1)
  else $error("nvu_host: buffer access took %0d wait states", waits);

  a_wait_cir :
  assert property (@(posedge clk) disable iff (!rst_n)
      pready && !held && is_cir |-> waits >= 1 && waits <= NVU_CIR_WAIT_MAX)
  else $error("nvu_host: CIR window access took %0d wait states", waits);

  a_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable && !pready |-> waits <= NVU_CIR_WAIT_MAX)
  else $error("nvu_host: access stalled");

  // ==========================================================================
  // Read ports of the other units
  // ==========================================================================
  int cir_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cir_age <= -1;
    end else if (host_cir_rd) begin
      cir_age <= cir_host_ready[host_cir_chain] ? -1 : 1;
    end else if (cir_age >= 0 && cir_host_ready[host_cir_chain]) begin
      cir_age <= -1;
    end else if (cir_age >= 0) begin
      cir_age <= cir_age + 1;
    end
  end

  a_cir_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      cir_age >= 0 |-> cir_age <= NVU_CIR_WAIT_MAX - 1)
  else $error("nvu_host: CIR read not answered in time");

  a_tx_buf_owner :
  assert property (@(posedge clk) disable iff (!rst_n) tx_buf_rd |-> seq_busy)
  else $error("nvu_host: TX buffer read while idle");

  a_rx_buf_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) dem_buf_we |=> !dem_buf_we)
  else $error("nvu_host: RX buffer writes in consecutive cycles");

  // ==========================================================================
  // Commands and configuration
  // ==========================================================================
  wire ctrl_wr = reg_wr && reg_wr_addr == NVU_REG_CTRL;

  a_cmd_origin :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_cmd_tx || host_cmd_rx || host_cmd_abort |-> $past(
      ctrl_wr
  ));

  a_cmd_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_cmd_tx || host_cmd_rx || host_cmd_abort |=> !host_cmd_tx && !host_cmd_rx && !host_cmd_abort);

  a_cmd_one_start :
  assert property (@(posedge clk) disable iff (!rst_n) !(host_cmd_tx && host_cmd_rx));

  a_cmd_delayed :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_cmd_delayed |-> host_cmd_tx || host_cmd_rx);

  a_cmd_idle :
  assert property (@(posedge clk) disable iff (!rst_n) host_cmd_tx || host_cmd_rx |-> !seq_busy);

  wire [209:0] active_view = {
    cfg_psr, cfg_dx_time, cfg_pto, cfg_fto, cfg_nco_init, cfg_acq_m, cfg_sts_frame, cfg_sfd
  };

  a_active_load :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $changed(
      active_view
  ) |-> $past(
      seq_cfg_load
  ) || host_cmd_tx || host_cmd_rx)
  else $error("nvu_host: active set changed without a start or a re-arm load");

  // ==========================================================================
  // Hold and result set
  // ==========================================================================
  a_hold_write :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $changed(
      host_hold
  ) |-> $past(
      reg_wr && reg_wr_addr == NVU_REG_HOLD
  ));

  a_hold_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_res_open && host_hold |=> res_num == $past(
      res_num
  ) && drop_cnt == $past(
      drop_cnt
  ) + 16'd1)
  else $error("nvu_host: set opened under hold");

  a_open_number :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_res_open && !host_hold |=> res_num == $past(
      res_num
  ) + 16'd1 && $stable(
      drop_cnt
  ));

  a_number_source :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $changed(
      res_num
  ) |-> $past(
      seq_res_open && !host_hold
  ));

  // ==========================================================================
  // Interrupt
  // ==========================================================================
  a_irq :
  assert property (@(posedge clk) irq == |(irq_pend & irq_en))
  else $error("nvu_host: irq does not follow IRQ_PEND and IRQ_EN");

endmodule

bind nvu_host nvu_host_chk u_nvu_host_chk (
    .*,
    .irq_pend(u_res.pend_q),
    .irq_en(u_res.irq_en_q),
    .res_num(u_res.res_num_q),
    .drop_cnt(u_res.drop_cnt_q),
    .host_hold(hold)
);
