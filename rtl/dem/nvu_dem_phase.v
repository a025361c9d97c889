// ============================================================================
// nvu_dem_phase.v : decision-directed phase error per 512 samples
// ============================================================================
module nvu_dem_phase (
    clk,
    rst_n,
    flush,
    block_start,
    block_fast,
    ph_valid,
    ph_re,
    ph_im,
    dem_phase_valid,
    dem_phase_err
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_dem_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer InW = NVU_DEM_Y_W + 1;
  localparam integer SumW = InW + 5;
  localparam integer CordW = 18;
  localparam integer AngW = NVU_DEM_PHASE_W;
  localparam integer IterW = 4;
  localparam integer LeadW = 5;
  localparam [LeadW-1:0] NormTop = 5'd14;
  localparam [IterW-1:0] IterLast = 4'd14;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire block_start;
  input wire block_fast;
  input wire ph_valid;
  input wire [InW-1:0] ph_re;
  input wire [InW-1:0] ph_im;
  output reg dem_phase_valid;
  output reg [AngW-1:0] dem_phase_err;

  // ==========================================================================
  // Sums over 512 samples
  // ==========================================================================
  // Eight symbols at 6.8 Mb/s and 32 at 27.2 Mb/s make one 512-sample block.
  reg                    fast_q;
  reg         [     4:0] count_q;
  reg signed  [SumW-1:0] sum_re_q;
  reg signed  [SumW-1:0] sum_im_q;
  reg                    load_q;
  reg signed  [SumW-1:0] load_re_q;
  reg signed  [SumW-1:0] load_im_q;

  wire        [     4:0] count_last = fast_q ? 5'd31 : 5'd7;
  wire signed [SumW-1:0] next_re = sum_re_q + {{(SumW - InW) {ph_re[InW-1]}}, ph_re};
  wire signed [SumW-1:0] next_im = sum_im_q + {{(SumW - InW) {ph_im[InW-1]}}, ph_im};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fast_q    <= 1'b0;
      count_q   <= 5'd0;
      sum_re_q  <= {SumW{1'b0}};
      sum_im_q  <= {SumW{1'b0}};
      load_q    <= 1'b0;
      load_re_q <= {SumW{1'b0}};
      load_im_q <= {SumW{1'b0}};
    end else if (flush | block_start) begin
      fast_q   <= block_start & block_fast;
      count_q  <= 5'd0;
      sum_re_q <= {SumW{1'b0}};
      sum_im_q <= {SumW{1'b0}};
      load_q   <= 1'b0;
    end else begin
      load_q <= 1'b0;
      if (ph_valid) begin
        if (count_q == count_last) begin
          count_q   <= 5'd0;
          sum_re_q  <= {SumW{1'b0}};
          sum_im_q  <= {SumW{1'b0}};
          load_q    <= 1'b1;
          load_re_q <= next_re;
          load_im_q <= next_im;
        end else begin
          count_q  <= count_q + 1'b1;
          sum_re_q <= next_re;
          sum_im_q <= next_im;
        end
      end
    end
  end

  // ==========================================================================
  // Normalization to 16 bits
  // ==========================================================================
  wire [SumW-1:0] abs_re = load_re_q[SumW-1] ? -load_re_q : load_re_q;
  wire [SumW-1:0] abs_im = load_im_q[SumW-1] ? -load_im_q : load_im_q;
  wire [SumW-1:0] abs_or = abs_re | abs_im;
  reg [LeadW-1:0] lead;
  integer b;

  always @(*) begin
    lead = {LeadW{1'b0}};
    for (b = 0; b < SumW; b = b + 1) begin
      if (abs_or[b]) lead = b[LeadW-1:0];
    end
  end

  wire [LeadW-1:0] norm_sh = (lead > NormTop) ? lead - NormTop : {LeadW{1'b0}};
  // After the shift the value fits in 16 bits, so the upper bits are sign copies
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SumW-1:0] norm_re = load_re_q >>> norm_sh;
  wire signed [SumW-1:0] norm_im = load_im_q >>> norm_sh;
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Vectoring CORDIC, one iteration per cycle
  // ==========================================================================
  function automatic [AngW-1:0] atan_step;
    input [IterW-1:0] i;
    begin
      case (i)
        4'd0:    atan_step = 16'd8192;
        4'd1:    atan_step = 16'd4836;
        4'd2:    atan_step = 16'd2555;
        4'd3:    atan_step = 16'd1297;
        4'd4:    atan_step = 16'd651;
        4'd5:    atan_step = 16'd326;
        4'd6:    atan_step = 16'd163;
        4'd7:    atan_step = 16'd81;
        4'd8:    atan_step = 16'd41;
        4'd9:    atan_step = 16'd20;
        4'd10:   atan_step = 16'd10;
        4'd11:   atan_step = 16'd5;
        4'd12:   atan_step = 16'd3;
        4'd13:   atan_step = 16'd1;
        default: atan_step = 16'd1;
      endcase
    end
  endfunction

  reg                     run_q;
  reg         [IterW-1:0] iter_q;
  reg signed  [CordW-1:0] x_q;
  reg signed  [CordW-1:0] y_q;
  reg         [ AngW-1:0] z_q;

  wire signed [CordW-1:0] x_in = norm_re[CordW-1:0];
  wire signed [CordW-1:0] y_in = norm_im[CordW-1:0];
  wire signed [CordW-1:0] x_shift = x_q >>> iter_q;
  wire signed [CordW-1:0] y_shift = y_q >>> iter_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q           <= 1'b0;
      iter_q          <= {IterW{1'b0}};
      x_q             <= {CordW{1'b0}};
      y_q             <= {CordW{1'b0}};
      z_q             <= {AngW{1'b0}};
      dem_phase_valid <= 1'b0;
      dem_phase_err   <= {AngW{1'b0}};
    end else if (flush) begin
      run_q           <= 1'b0;
      dem_phase_valid <= 1'b0;
    end else begin
      dem_phase_valid <= 1'b0;
      if (load_q) begin
        // Left half plane: start half a turn round so the iterations converge
        run_q  <= 1'b1;
        iter_q <= {IterW{1'b0}};
        x_q    <= x_in[CordW-1] ? -x_in : x_in;
        y_q    <= x_in[CordW-1] ? -y_in : y_in;
        z_q    <= x_in[CordW-1] ? 16'h8000 : 16'h0000;
      end else if (run_q) begin
        if (y_q[CordW-1]) begin
          x_q <= x_q - y_shift;
          y_q <= y_q + x_shift;
          z_q <= z_q - atan_step(iter_q);
        end else begin
          x_q <= x_q + y_shift;
          y_q <= y_q - x_shift;
          z_q <= z_q + atan_step(iter_q);
        end
        iter_q <= iter_q + 1'b1;
        if (iter_q == IterLast) begin
          run_q <= 1'b0;
          dem_phase_valid <= 1'b1;
        end
      end
      if (run_q && iter_q == IterLast) begin
        dem_phase_err <= y_q[CordW-1] ? z_q - atan_step(iter_q) : z_q + atan_step(iter_q);
      end
    end
  end

endmodule
