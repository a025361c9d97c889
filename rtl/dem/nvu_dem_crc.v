// ============================================================================
// nvu_dem_crc.v : CRC-16 over DATA_W bits per step
// ============================================================================
module nvu_dem_crc #(
    parameter integer DATA_W = 8
) (
    clk,
    rst_n,
    dem_clear,
    crc_init,
    crc_valid,
    crc_octet,
    crc_value,
    crc_zero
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
  input wire dem_clear;
  input wire crc_init;
  input wire crc_valid;
  input wire [DATA_W-1:0] crc_octet;
  output wire [NVU_CRC_W-1:0] crc_value;
  output wire crc_zero;

  // ==========================================================================
  // Register update
  // ==========================================================================
  reg [NVU_CRC_W-1:0] crc_q;
  reg [NVU_CRC_W-1:0] crc_start;
  reg [NVU_CRC_W-1:0] crc_next;
  integer bit_index;

  // Bit 0 of the input is the first bit sent
  always @(*) begin
    crc_start = crc_init ? {NVU_CRC_W{1'b0}} : crc_q;
    crc_next  = crc_start;
    for (bit_index = 0; bit_index < DATA_W; bit_index = bit_index + 1) begin
      if (crc_next[0] ^ crc_octet[bit_index]) begin
        crc_next = (crc_next >> 1) ^ NVU_CRC_POLY_REV;
      end else begin
        crc_next = crc_next >> 1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_q <= {NVU_CRC_W{1'b0}};
    end else if (dem_clear) begin
      crc_q <= {NVU_CRC_W{1'b0}};
    end else if (crc_valid) begin
      crc_q <= crc_next;
    end else if (crc_init) begin
      crc_q <= {NVU_CRC_W{1'b0}};
    end
  end

  assign crc_value = crc_q;
  assign crc_zero  = (crc_q == {NVU_CRC_W{1'b0}});

endmodule
