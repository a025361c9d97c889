// ============================================================================
// nvu_rfe_nco.v : NCO phase accumulator and lane phase addresses
// ============================================================================
module nvu_rfe_nco (
    clk,
    rst_n,
    seq_rx_start,
    cfo_nco_word,
    cfo_nco_load,
    nco_phase,
    nco_addr_s1
);

  // Shared constants, most of them used by other units
  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_rfe_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire seq_rx_start;
  input wire [NVU_NCO_W-1:0] cfo_nco_word;
  input wire cfo_nco_load;
  output reg [NVU_NCO_W-1:0] nco_phase;
  output reg [NVU_LANES*NVU_ROT_AW-1:0] nco_addr_s1;

  localparam [NVU_NCO_W-1:0] ROUND_HALF = 1 << (NVU_NCO_W - NVU_ROT_AW - 1);

  reg [NVU_NCO_W-1:0] nco_step;

  // Phase and cycle step of eight samples
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_phase <= {NVU_NCO_W{1'b0}};
      nco_step  <= {NVU_NCO_W{1'b0}};
    end else begin
      if (seq_rx_start) begin
        nco_phase <= {NVU_NCO_W{1'b0}};
      end else begin
        nco_phase <= nco_phase + nco_step;
      end
      if (cfo_nco_load) begin
        nco_step <= {cfo_nco_word[NVU_NCO_W-4:0], 3'b000};
      end
    end
  end

  // Lane offsets, with the address rounding folded in
  genvar k;
  generate
    for (k = 0; k < NVU_LANES; k = k + 1) begin : g_lane
      wire [NVU_NCO_W-1:0] lane_multiple = k;
      wire [NVU_NCO_W-1:0] offset_next = cfo_nco_word * lane_multiple + ROUND_HALF;
      // The low phase bits only carry into the address
      /* verilator lint_off UNUSEDSIGNAL */
      wire [NVU_NCO_W-1:0] lane_phase;
      /* verilator lint_on UNUSEDSIGNAL */
      reg  [NVU_NCO_W-1:0] lane_offset;

      assign lane_phase = nco_phase + lane_offset;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          lane_offset <= ROUND_HALF;
          nco_addr_s1[k*NVU_ROT_AW+:NVU_ROT_AW] <= {NVU_ROT_AW{1'b0}};
        end else begin
          if (cfo_nco_load) begin
            lane_offset <= offset_next;
          end
          nco_addr_s1[k*NVU_ROT_AW+:NVU_ROT_AW] <= lane_phase[NVU_NCO_W-1-:NVU_ROT_AW];
        end
      end
    end
  endgenerate

endmodule
