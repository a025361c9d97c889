// ============================================================================
// equiv_fv.sv : reset-started miter of an original and a mutant
// ============================================================================

module equiv_fv (
    input wire clk,
    input wire rst_n
);

  // Every input of the miter other than the clock and reset is left open here, so the proof
  // script turns it into a free input that can change in every step.
  reg start_q = 1'b1;

  always @(posedge clk) start_q <= 1'b0;

  always @* begin
    if (start_q) assume (!rst_n);
  end

  miter u_miter (
      .in_clk  (clk),
      .in_rst_n(rst_n)
  );

endmodule
