// ============================================================================
// accuracy_tables.svh : SFD tables for the accuracy tests
// ============================================================================
// SFD_TABLE words, element j in bits [2j+1:2j]. The example table of length 8
// starts with -1. This one swaps its first two elements, so the preamble-end
// symbol is a 0 element and the next one a -1.
localparam logic [31:0] ACCURACY_SFD8_ZERO_FIRST = 32'h0000_F47C;
