// ============================================================================
// ihp_cells.v : IHP SG13G2 cell ports for lint
// ============================================================================
// The cell library models hold specify paths that slang rejects, so lint takes
// the ports of the cells that the RTL instantiates from here. Synthesis reads
// the cells from their Liberty files instead.
(* blackbox *)
module sg13g2_dfrbpq_1 (
    output wire Q,
    input  wire CLK,
    input  wire D,
    input  wire RESET_B
);
endmodule
