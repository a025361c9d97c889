// ============================================================================
// coverage.vlt : coverage scope and exclusions
// ============================================================================
`verilator_config

// Testbench, models and checkers
coverage_off -file "dv/*"

// Simulator's own standard package
coverage_off -file "*/verilated_std.sv"

// Generated refinement table. Each case item is a table entry, not logic, and
// which entries a frame reads depends on its fractional delay and offset. The
// results that read it are compared with the bit-exact model.
coverage_off -file "rtl/fp/nvu_fp_tpl_rom.v"
