// ============================================================================
// nvu_rst_sync.v : reset synchronizer, behavioral model
// ============================================================================
module nvu_rst_sync (
    input  wire clk,
    input  wire rst_n,
    output wire rst_sync_n
);

  // The second stage drives asynchronous resets, the first only its data input
  /* verilator lint_off SYNCASYNCNET */
  reg [1:0] sync_q;
  /* verilator lint_on SYNCASYNCNET */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_q <= 2'b00;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  assign rst_sync_n = sync_q[1];

endmodule
