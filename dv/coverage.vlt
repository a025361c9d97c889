// ============================================================================
// coverage.vlt : coverage scope and exclusions
// ============================================================================
`verilator_config

// Testbench, models and checkers
coverage_off -file "dv/*"

// Simulator's own standard package
coverage_off -file "*/verilated_std.sv"
