// ============================================================================
// nvu_rst_sync.v : reset synchronizer on IHP SG13G2 flops
// ============================================================================
module nvu_rst_sync (
    input  wire clk,
    input  wire rst_n,
    output wire rst_sync_n
);

  wire meta_q;
  wire sync_q;

  // Named library flops keep both stages through synthesis, so they are never
  // merged, retimed or replaced by a single flop
  (* keep *)
  sg13g2_dfrbpq_1 u_sync_meta (
      .CLK    (clk),
      .D      (1'b1),
      .RESET_B(rst_n),
      .Q      (meta_q)
  );

  (* keep *)
  sg13g2_dfrbpq_1 u_sync_out (
      .CLK    (clk),
      .D      (meta_q),
      .RESET_B(rst_n),
      .Q      (sync_q)
  );

  assign rst_sync_n = sync_q;

endmodule
