// ============================================================================
// nvu_tb_fp_trace.sv : STS CIR reads and first-path results into the trace
// ============================================================================

module nvu_tb_fp_trace (
    input logic        clk,
    input logic [47:0] sts_cir_i,
    input logic [47:0] sts_cir_q,
    input logic [ 7:0] cfo_res_span,
    input logic [ 7:0] cfo_span_sts,
    input logic        cfg_chain,
    input logic [ 8:0] cfg_cir_peak,
    input logic [15:0] cfg_cfo_scale,
    input logic [ 7:0] cfg_fp_noise,
    input logic [ 7:0] cfg_fp_peak,
    input logic [ 1:0] cfg_sts_segs,
    input logic [ 7:0] cfg_sts_offset,
    input logic [ 7:0] cfg_sts_pnr,
    input logic        fp_sts_rd,
    input logic [ 5:0] fp_sts_addr,
    input logic        fp_done,
    input logic [18:0] fp_index,
    input logic [18:0] fp_sts_index,
    input logic        fp_sts_trust
);

  // Device index from the instance path, because one bind serves both devices
  int         device_index = -1;
  bit         forced;

  logic       read_q = 1'b0;
  logic [5:0] addr_q = '0;

  initial begin
    device_index = nvu_tb_e2e.device_of($sformatf("%m"));
    forced = $test$plusargs("fptrace");
  end

  // A tap arrives one cycle after its read, both chains on one line
  always @(negedge clk)
    if (device_index >= 0 && (forced || nvu_tb_e2e.dump_adc[device_index])) begin
      if (read_q)
        nvu_tb_e2e.trace($sformatf("ST %0d %0d %0d %0d %0d %0d", device_index, addr_q,
                                   $signed(sts_cir_i[23:0]), $signed(sts_cir_q[23:0]),
                                   $signed(sts_cir_i[47:24]), $signed(sts_cir_q[47:24])));
      if (fp_done)
        nvu_tb_e2e.trace($sformatf(
                         "SF %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
                         device_index, nvu_tb_e2e.sys_cycle[device_index], fp_index,
                         fp_sts_index, fp_sts_trust, cfo_res_span, cfo_span_sts, cfg_chain,
                         cfg_cir_peak, cfg_fp_noise, cfg_fp_peak, cfg_sts_segs,
                         $signed(cfg_sts_offset), cfg_sts_pnr, cfg_cfo_scale));
    end

  always @(posedge clk) begin
    read_q <= fp_sts_rd;
    addr_q <= fp_sts_addr;
  end

endmodule

bind nvu_fp nvu_tb_fp_trace u_fp_trace (.*);
