// ============================================================================
// nvu_dem_finger.v : rake fingers and weights from the SFD template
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
    finger_wq,
    finger_shift,
    enable,
    word_valid,
    word_res,
    word_slips,
    cfo_res_tpl,
    renew_busy,
    renew_start,
    renew_disp,
    renew_commit,
    set_valid,
    set_slips,
    set_wi,
    set_wq
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_sfd_defs.vh"
  `include "nvu_dem_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer FINGERS = NVU_DEM_FINGERS;

  localparam integer F = FINGERS;
  localparam integer FingerW = (F > 1) ? $clog2(F) : 1;
  localparam integer SetW = F * NVU_DEM_SETS * NVU_DEM_WGT_W;
  localparam integer ResW = NVU_DEM_RES_W;
  localparam integer DispW = NVU_DEM_DISP_W;
  localparam integer TapW = NVU_DEM_TPL_W;
  localparam integer CoefW = NVU_DEM_COEF_W;
  localparam integer ProdW = NVU_DEM_IPROD_W;
  localparam integer IdxW = NVU_SFD_TAP_AW + 3;
  localparam integer SlotW = $clog2(NVU_DEM_SETS * F);
  localparam integer WgtW = NVU_DEM_WGT_W;

  localparam integer StepDownI = -NVU_DEM_RENEW_STEP;
  localparam integer WgtHighI = (1 << (WgtW - 1)) - 1;
  localparam integer WgtLowI = -(1 << (WgtW - 1));
  localparam signed [ResW:0] DispHigh = NVU_DEM_DISP_MAX[ResW:0];
  localparam signed [ResW:0] DispLow = NVU_DEM_DISP_MIN[ResW:0];
  localparam signed [DispW:0] StepUp = NVU_DEM_RENEW_STEP[DispW:0];
  localparam signed [DispW:0] StepDown = StepDownI[DispW:0];
  localparam signed [ProdW-1:0] WgtHigh = WgtHighI[ProdW-1:0];
  localparam signed [ProdW-1:0] WgtLow = WgtLowI[ProdW-1:0];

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
  output wire [NVU_DEM_SHIFT_W-1:0] finger_shift;
  input wire enable;
  input wire word_valid;
  input wire [ResW-1:0] word_res;
  input wire [NVU_DEM_SLIPS_W-1:0] word_slips;
  input wire [ResW-1:0] cfo_res_tpl;
  output reg renew_busy;
  output wire renew_start;
  output reg signed [DispW-1:0] renew_disp;
  output reg renew_commit;
  output reg set_valid;
  output reg [NVU_DEM_SLIPS_W-1:0] set_slips;
  output wire [SetW-1:0] set_wi;
  output wire [SetW-1:0] set_wq;

  // ==========================================================================
  // Template scan
  // ==========================================================================
  reg                       scan_q;
  reg  [NVU_SFD_TAP_AW-1:0] addr_q;
  reg                       take_q;
  reg  [NVU_SFD_TAP_AW-1:0] take_tap_q;
  reg                       last_q;
  reg                       norm_q;
  reg                       shift_q;

  // Renewals run only after the scan, so the two never share the template port
  wire [NVU_SFD_TAP_AW-1:0] renew_addr;
  assign dem_tpl_addr = renew_busy ? renew_addr : addr_q;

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

  assign finger_shift = wgt_shift;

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

  // ==========================================================================
  // Interpolation coefficients, 1/256
  // ==========================================================================
  // Least-squares fit to the raised-cosine pulse, row p for a path p/16 sample later; entry i
  // weighs template tap u - 2 + i.
  function automatic [NVU_DEM_ITAPS*CoefW-1:0] coef_row;
    input [NVU_DEM_PHASE16_W-1:0] phase;
    begin
      case (phase)
        4'd0:    coef_row = {10'sd0, 10'sd256, 10'sd0, 10'sd0};
        4'd1:    coef_row = {-10'sd13, 10'sd254, 10'sd16, -10'sd6};
        4'd2:    coef_row = {-10'sd23, 10'sd248, 10'sd33, -10'sd12};
        4'd3:    coef_row = {-10'sd32, 10'sd240, 10'sd53, -10'sd18};
        4'd4:    coef_row = {-10'sd38, 10'sd228, 10'sd73, -10'sd24};
        4'd5:    coef_row = {-10'sd42, 10'sd214, 10'sd94, -10'sd30};
        4'd6:    coef_row = {-10'sd44, 10'sd197, 10'sd116, -10'sd35};
        4'd7:    coef_row = {-10'sd44, 10'sd179, 10'sd137, -10'sd39};
        4'd8:    coef_row = {-10'sd42, 10'sd158, 10'sd158, -10'sd42};
        4'd9:    coef_row = {-10'sd39, 10'sd137, 10'sd179, -10'sd44};
        4'd10:   coef_row = {-10'sd35, 10'sd116, 10'sd197, -10'sd44};
        4'd11:   coef_row = {-10'sd30, 10'sd94, 10'sd214, -10'sd42};
        4'd12:   coef_row = {-10'sd24, 10'sd73, 10'sd228, -10'sd38};
        4'd13:   coef_row = {-10'sd18, 10'sd53, 10'sd240, -10'sd32};
        4'd14:   coef_row = {-10'sd12, 10'sd33, 10'sd248, -10'sd23};
        default: coef_row = {-10'sd6, 10'sd16, 10'sd254, -10'sd13};
      endcase
    end
  endfunction

  // ==========================================================================
  // Displacement of the word read
  // ==========================================================================
  wire signed [ResW:0] disp_full = $signed(
      {word_res[ResW-1], word_res}
  ) - $signed(
      {cfo_res_tpl[ResW-1], cfo_res_tpl}
  );
  // The limit leaves the upper bits as sign copies
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [ResW:0] disp_limited = (disp_full > DispHigh) ? DispHigh :
      (disp_full < DispLow) ? DispLow : disp_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [DispW-1:0] disp = disp_limited[DispW-1:0];

  reg have_q;
  reg [NVU_DEM_SLIPS_W-1:0] slips_q;
  wire signed [DispW:0] moved = $signed(
      {disp[DispW-1], disp}
  ) - $signed(
      {renew_disp[DispW-1], renew_disp}
  );
  wire far = (moved >= StepUp) || (moved <= StepDown);

  assign renew_start = enable & ~renew_busy & word_valid & (~have_q | far | (word_slips != slips_q));

  // E = (D + 4) >>> 3 in 1/16 sample, k = E >>> 4, p = E mod 16
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [DispW:0] disp_round = $signed({disp[DispW-1], disp}) + 10'sd4;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [DispW-3:0] sixteenths = disp_round[DispW:3];

  // ==========================================================================
  // Template reads
  // ==========================================================================
  reg run_q;
  reg [2:0] shift_k_q;
  reg [NVU_DEM_PHASE16_W-1:0] phase_q;
  reg [FingerW-1:0] ifinger_q;
  reg [1:0] iset_q;
  reg [1:0] ipos_q;

  wire last_tap = (ipos_q == 2'd3);
  wire last_set = last_tap & (iset_q == 2'd2);
  wire last_read = last_set & (ifinger_q == F[FingerW-1:0] - 1'b1);

  // Tap t_f - k + set + tap - 3 covers u - 2 to u + 1 of W_-1, W_0 and W_+1 in turn
  wire [NVU_SFD_TAP_AW-1:0] centre = finger_tap[ifinger_q*NVU_SFD_TAP_AW+:NVU_SFD_TAP_AW];
  wire signed [IdxW-1:0] tap_index = $signed(
      {3'b000, centre}
  ) - $signed(
      {{(IdxW - 3) {shift_k_q[2]}}, shift_k_q}
  ) + $signed(
      {6'd0, iset_q}
  ) + $signed(
      {6'd0, ipos_q}
  ) - 8'sd3;
  wire tap_outside = (tap_index[IdxW-1:NVU_SFD_TAP_AW] != 3'b000);

  assign renew_addr = tap_index[NVU_SFD_TAP_AW-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      renew_busy <= 1'b0;
      have_q     <= 1'b0;
      run_q      <= 1'b0;
      renew_disp <= {DispW{1'b0}};
      slips_q    <= {NVU_DEM_SLIPS_W{1'b0}};
      shift_k_q  <= 3'd0;
      phase_q    <= {NVU_DEM_PHASE16_W{1'b0}};
      ifinger_q  <= {FingerW{1'b0}};
      iset_q     <= 2'd0;
      ipos_q     <= 2'd0;
    end else if (flush | start) begin
      renew_busy <= 1'b0;
      have_q <= 1'b0;
      run_q <= 1'b0;
    end else begin
      if (renew_start) begin
        renew_busy <= 1'b1;
        have_q     <= 1'b1;
        run_q      <= 1'b1;
        renew_disp <= disp;
        slips_q    <= word_slips;
        shift_k_q  <= sixteenths[DispW-3:4];
        phase_q    <= sixteenths[3:0];
        ifinger_q  <= {FingerW{1'b0}};
        iset_q     <= 2'd0;
        ipos_q     <= 2'd0;
      end else if (run_q) begin
        ipos_q <= ipos_q + 1'b1;
        if (last_tap) iset_q <= last_set ? 2'd0 : iset_q + 1'b1;
        if (last_set) ifinger_q <= ifinger_q + 1'b1;
        if (last_read) run_q <= 1'b0;
      end
      if (renew_commit) renew_busy <= 1'b0;
    end
  end

  // ==========================================================================
  // Multiply and accumulate, one tap per cycle
  // ==========================================================================
  reg read_valid_q;
  reg read_zero_q;
  reg read_last_q;
  reg [1:0] read_tap_q;
  reg [1:0] read_set_q;
  reg [FingerW-1:0] read_finger_q;

  reg prod_valid_q;
  reg prod_last_q;
  reg [1:0] prod_tap_q;
  reg [1:0] prod_set_q;
  reg [FingerW-1:0] prod_finger_q;
  reg signed [ProdW-1:0] prod_i_q;
  reg signed [ProdW-1:0] prod_q_q;

  reg acc_done_q;
  reg acc_last_q;
  reg [1:0] acc_set_q;
  reg [FingerW-1:0] acc_finger_q;
  reg signed [ProdW-1:0] acc_i_q;
  reg signed [ProdW-1:0] acc_q_q;

  wire [NVU_DEM_ITAPS*CoefW-1:0] row = coef_row(phase_q);
  wire signed [CoefW-1:0] coef = row[read_tap_q*CoefW+:CoefW];
  wire signed [TapW-1:0] tpl_i = read_zero_q ? {TapW{1'b0}} : sfd_tpl_data[0+:TapW];
  wire signed [TapW-1:0] tpl_q = read_zero_q ? {TapW{1'b0}} : sfd_tpl_data[NVU_CIR_W+:TapW];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q  <= 1'b0;
      read_zero_q   <= 1'b0;
      read_last_q   <= 1'b0;
      read_tap_q    <= 2'd0;
      read_set_q    <= 2'd0;
      read_finger_q <= {FingerW{1'b0}};
      prod_valid_q  <= 1'b0;
      prod_last_q   <= 1'b0;
      prod_tap_q    <= 2'd0;
      prod_set_q    <= 2'd0;
      prod_finger_q <= {FingerW{1'b0}};
      acc_done_q    <= 1'b0;
      acc_last_q    <= 1'b0;
      acc_set_q     <= 2'd0;
      acc_finger_q  <= {FingerW{1'b0}};
      renew_commit  <= 1'b0;
    end else if (flush | start) begin
      read_valid_q <= 1'b0;
      read_last_q  <= 1'b0;
      prod_valid_q <= 1'b0;
      prod_last_q  <= 1'b0;
      acc_done_q   <= 1'b0;
      acc_last_q   <= 1'b0;
      renew_commit <= 1'b0;
    end else begin
      read_valid_q  <= run_q;
      read_zero_q   <= tap_outside;
      read_last_q   <= run_q & last_read;
      read_tap_q    <= ipos_q;
      read_set_q    <= iset_q;
      read_finger_q <= ifinger_q;

      prod_valid_q  <= read_valid_q;
      prod_last_q   <= read_last_q;
      prod_tap_q    <= read_tap_q;
      prod_set_q    <= read_set_q;
      prod_finger_q <= read_finger_q;

      acc_done_q    <= prod_valid_q & (prod_tap_q == 2'd3);
      acc_last_q    <= prod_last_q;
      acc_set_q     <= prod_set_q;
      acc_finger_q  <= prod_finger_q;

      renew_commit  <= acc_last_q;
    end
  end

  always @(posedge clk) begin
    prod_i_q <= tpl_i * coef;
    prod_q_q <= tpl_q * coef;
    acc_i_q  <= ((prod_tap_q == 2'd0) ? {ProdW{1'b0}} : acc_i_q) + prod_i_q;
    acc_q_q  <= ((prod_tap_q == 2'd0) ? {ProdW{1'b0}} : acc_q_q) + prod_q_q;
  end

  // ==========================================================================
  // Scaling, saturation and the sets in force
  // ==========================================================================
  wire [4:0] interp_shift = {1'b0, wgt_shift} + NVU_DEM_COEF_SHIFT[4:0];
  wire signed [ProdW-1:0] scaled_i = acc_i_q >>> interp_shift;
  wire signed [ProdW-1:0] scaled_q = acc_q_q >>> interp_shift;
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [ProdW-1:0] limited_i = (scaled_i > WgtHigh) ? WgtHigh :
      (scaled_i < WgtLow) ? WgtLow : scaled_i;
  wire signed [ProdW-1:0] limited_q = (scaled_q > WgtHigh) ? WgtHigh :
      (scaled_q < WgtLow) ? WgtLow : scaled_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // Slot 3f + j holds finger f of W_-1, W_0 and W_+1 for j = 0, 1, 2
  integer n;
  reg [WgtW-1:0] next_i_q[0:NVU_DEM_SETS*F-1];
  reg [WgtW-1:0] next_q_q[0:NVU_DEM_SETS*F-1];
  reg [WgtW-1:0] wi_q[0:NVU_DEM_SETS*F-1];
  reg [WgtW-1:0] wq_q[0:NVU_DEM_SETS*F-1];

  // With a single finger the slot needs one bit less than the product
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FingerW+1:0] acc_slot_full = acc_finger_q * 2'd3 + {{FingerW{1'b0}}, acc_set_q};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SlotW-1:0] acc_slot = acc_slot_full[SlotW-1:0];

  always @(posedge clk) begin
    if (acc_done_q) begin
      next_i_q[acc_slot] <= limited_i[WgtW-1:0];
      next_q_q[acc_slot] <= limited_q[WgtW-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_valid <= 1'b0;
      set_slips <= {NVU_DEM_SLIPS_W{1'b0}};
      for (n = 0; n < NVU_DEM_SETS * F; n = n + 1) begin
        wi_q[n] <= {WgtW{1'b0}};
        wq_q[n] <= {WgtW{1'b0}};
      end
    end else if (flush | start) begin
      set_valid <= 1'b0;
    end else if (renew_commit) begin
      set_valid <= 1'b1;
      set_slips <= slips_q;
      for (n = 0; n < NVU_DEM_SETS * F; n = n + 1) begin
        wi_q[n] <= next_i_q[n];
        wq_q[n] <= next_q_q[n];
      end
    end
  end

  // Set j of finger f leaves at [(j F + f) W +: W]
  generate
    for (g = 0; g < NVU_DEM_SETS * F; g = g + 1) begin : g_set_out
      assign set_wi[((g%NVU_DEM_SETS)*F+g/NVU_DEM_SETS)*WgtW+:WgtW] = wi_q[g];
      assign set_wq[((g%NVU_DEM_SETS)*F+g/NVU_DEM_SETS)*WgtW+:WgtW] = wq_q[g];
    end
  endgenerate

endmodule
