// ============================================================================
// nvu_dem_finger.v : rake finger selection from the SFD template
// ============================================================================
module nvu_dem_finger (
    clk,
    rst_n,
    flush,
    start,
    dem_tpl_addr,
    sfd_tpl_data,
    done,
    finger_tap,
    finger_wi,
    finger_wq
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_sfd_defs.vh"
  `include "nvu_dem_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer FINGERS = NVU_DEM_FINGERS;

  localparam integer F = FINGERS;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire start;
  output wire [NVU_SFD_TAP_AW-1:0] dem_tpl_addr;
  // The template parts are sign-extended from 18 bits
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [2*NVU_CIR_W-1:0] sfd_tpl_data;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg done;
  output wire [F*NVU_SFD_TAP_AW-1:0] finger_tap;
  output wire [F*NVU_DEM_WGT_W-1:0] finger_wi;
  output wire [F*NVU_DEM_WGT_W-1:0] finger_wq;

  // ==========================================================================
  // Template scan
  // ==========================================================================
  reg                      scan_q;
  reg [NVU_SFD_TAP_AW-1:0] addr_q;
  reg                      take_q;
  reg [NVU_SFD_TAP_AW-1:0] take_tap_q;
  reg                      last_q;
  reg                      norm_q;
  reg                      shift_q;

  assign dem_tpl_addr = addr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_q     <= 1'b0;
      addr_q     <= {NVU_SFD_TAP_AW{1'b0}};
      take_q     <= 1'b0;
      take_tap_q <= {NVU_SFD_TAP_AW{1'b0}};
      last_q     <= 1'b0;
      norm_q     <= 1'b0;
      shift_q    <= 1'b0;
      done       <= 1'b0;
    end else if (flush) begin
      scan_q     <= 1'b0;
      addr_q     <= {NVU_SFD_TAP_AW{1'b0}};
      take_q     <= 1'b0;
      take_tap_q <= {NVU_SFD_TAP_AW{1'b0}};
      last_q     <= 1'b0;
      norm_q     <= 1'b0;
      shift_q    <= 1'b0;
      done       <= 1'b0;
    end else begin
      if (start) begin
        scan_q <= 1'b1;
        addr_q <= {NVU_SFD_TAP_AW{1'b0}};
      end else if (scan_q) begin
        addr_q <= addr_q + 1'b1;
        if (&addr_q) scan_q <= 1'b0;
      end
      take_q     <= scan_q & ~start;
      take_tap_q <= addr_q;
      last_q     <= scan_q & ~start & (&addr_q);
      norm_q     <= last_q;
      shift_q    <= norm_q;
      done       <= shift_q;
    end
  end

  // ==========================================================================
  // Strongest taps, sorted by |I| + |Q|
  // ==========================================================================
  wire signed [ NVU_DEM_TPL_W-1:0] tap_i = sfd_tpl_data[0+:NVU_DEM_TPL_W];
  wire signed [ NVU_DEM_TPL_W-1:0] tap_q = sfd_tpl_data[NVU_CIR_W+:NVU_DEM_TPL_W];
  wire        [ NVU_DEM_TPL_W-1:0] abs_i = tap_i[NVU_DEM_TPL_W-1] ? -tap_i : tap_i;
  wire        [ NVU_DEM_TPL_W-1:0] abs_q = tap_q[NVU_DEM_TPL_W-1] ? -tap_q : tap_q;
  wire        [NVU_DEM_TMAG_W-1:0] tap_mag = {1'b0, abs_i} + {1'b0, abs_q};

  reg         [             F-1:0] sel_valid_q;
  reg         [NVU_DEM_TMAG_W-1:0] sel_mag_q                                       [0:F-1];
  reg         [NVU_SFD_TAP_AW-1:0] sel_tap_q                                       [0:F-1];
  reg         [ NVU_DEM_TPL_W-1:0] sel_i_q                                         [0:F-1];
  reg         [ NVU_DEM_TPL_W-1:0] sel_q_q                                         [0:F-1];
  wire        [             F-1:0] beats;

  genvar g;
  generate
    for (g = 0; g < F; g = g + 1) begin : g_beats
      assign beats[g] = ~sel_valid_q[g] | (tap_mag > sel_mag_q[g]);
    end
  endgenerate

  // Ties keep the earlier tap, because only a larger magnitude moves an entry down.
  integer f;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_valid_q <= {F{1'b0}};
      for (f = 0; f < F; f = f + 1) begin
        sel_mag_q[f] <= {NVU_DEM_TMAG_W{1'b0}};
        sel_tap_q[f] <= {NVU_SFD_TAP_AW{1'b0}};
        sel_i_q[f]   <= {NVU_DEM_TPL_W{1'b0}};
        sel_q_q[f]   <= {NVU_DEM_TPL_W{1'b0}};
      end
    end else if (flush | start) begin
      sel_valid_q <= {F{1'b0}};
    end else if (take_q) begin
      for (f = 0; f < F; f = f + 1) begin
        if (beats[f] && (f == 0 || !beats[f-1])) begin
          sel_valid_q[f] <= 1'b1;
          sel_mag_q[f]   <= tap_mag;
          sel_tap_q[f]   <= take_tap_q;
          sel_i_q[f]     <= tap_i;
          sel_q_q[f]     <= tap_q;
        end else if (beats[f] && f > 0) begin
          sel_valid_q[f] <= sel_valid_q[f-1];
          sel_mag_q[f]   <= sel_mag_q[f-1];
          sel_tap_q[f]   <= sel_tap_q[f-1];
          sel_i_q[f]     <= sel_i_q[f-1];
          sel_q_q[f]     <= sel_q_q[f-1];
        end
      end
    end
  end

  // ==========================================================================
  // Weight scaling
  // ==========================================================================
  // The largest part over all fingers sets one shift, so the weights keep their ratios.
  reg [NVU_DEM_TPL_W-1:0] part_max;
  reg [NVU_DEM_TPL_W-1:0] part_abs;
  always @(*) begin
    part_max = {NVU_DEM_TPL_W{1'b0}};
    for (f = 0; f < F; f = f + 1) begin
      part_abs = sel_i_q[f][NVU_DEM_TPL_W-1] ? -sel_i_q[f] : sel_i_q[f];
      if (part_abs > part_max) part_max = part_abs;
      part_abs = sel_q_q[f][NVU_DEM_TPL_W-1] ? -sel_q_q[f] : sel_q_q[f];
      if (part_abs > part_max) part_max = part_abs;
    end
  end

  reg [NVU_DEM_TPL_W-1:0] part_max_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) part_max_q <= {NVU_DEM_TPL_W{1'b0}};
    else if (norm_q) part_max_q <= part_max;
  end

  reg [NVU_DEM_SHIFT_W-1:0] wgt_shift;
  integer b;
  always @(*) begin
    wgt_shift = {NVU_DEM_SHIFT_W{1'b0}};
    for (b = NVU_DEM_WGT_W - 1; b < NVU_DEM_TPL_W; b = b + 1) begin
      if (part_max_q[b]) wgt_shift = b[NVU_DEM_SHIFT_W-1:0] - NVU_DEM_WGT_TOP;
    end
  end

  reg  [NVU_SFD_TAP_AW-1:0] tap_out_q[0:F-1];
  reg  [ NVU_DEM_WGT_W-1:0] wi_out_q [0:F-1];
  reg  [ NVU_DEM_WGT_W-1:0] wq_out_q [0:F-1];
  wire [ NVU_DEM_WGT_W-1:0] wi_new   [0:F-1];
  wire [ NVU_DEM_WGT_W-1:0] wq_new   [0:F-1];

  generate
    for (g = 0; g < F; g = g + 1) begin : g_scale
      // The shift leaves every weight within 8 bits, so the upper bits are sign copies
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [NVU_DEM_TPL_W-1:0] wi_full = $signed(sel_i_q[g]) >>> wgt_shift;
      wire signed [NVU_DEM_TPL_W-1:0] wq_full = $signed(sel_q_q[g]) >>> wgt_shift;
      /* verilator lint_on UNUSEDSIGNAL */
      assign wi_new[g] = sel_valid_q[g] ? wi_full[NVU_DEM_WGT_W-1:0] : {NVU_DEM_WGT_W{1'b0}};
      assign wq_new[g] = sel_valid_q[g] ? wq_full[NVU_DEM_WGT_W-1:0] : {NVU_DEM_WGT_W{1'b0}};
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (f = 0; f < F; f = f + 1) begin
        tap_out_q[f] <= {NVU_SFD_TAP_AW{1'b0}};
        wi_out_q[f]  <= {NVU_DEM_WGT_W{1'b0}};
        wq_out_q[f]  <= {NVU_DEM_WGT_W{1'b0}};
      end
    end else if (shift_q) begin
      for (f = 0; f < F; f = f + 1) begin
        tap_out_q[f] <= sel_tap_q[f];
        wi_out_q[f]  <= wi_new[f];
        wq_out_q[f]  <= wq_new[f];
      end
    end
  end

  generate
    for (g = 0; g < F; g = g + 1) begin : g_out
      assign finger_tap[g*NVU_SFD_TAP_AW+:NVU_SFD_TAP_AW] = tap_out_q[g];
      assign finger_wi[g*NVU_DEM_WGT_W+:NVU_DEM_WGT_W]    = wi_out_q[g];
      assign finger_wq[g*NVU_DEM_WGT_W+:NVU_DEM_WGT_W]    = wq_out_q[g];
    end
  endgenerate

endmodule
