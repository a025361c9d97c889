// ============================================================================
// ihp_waivers.vlt : Verilator waivers for IHP SG13G2 models
// ============================================================================
`verilator_config

// PDK models are used as delivered
lint_off -file "*/libs.ref/sg13g2_sram/verilog/*"
lint_off -rule MULTIDRIVEN -file "*/libs.ref/sg13g2_sram/verilog/*"

// Cell port declarations have no body
lint_off -file "*syn/ihp_cells.v"
