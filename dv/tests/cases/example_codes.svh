// ============================================================================
// example_codes.svh : example preamble codes and SFD tables
// ============================================================================
// Legendre codes of length 31 and 127 and the example SFD tables, as CODE and
// SFD_TABLE register words.

localparam logic [31:0] EXAMPLE_CODE31_0  = 32'hDFD5_75D4;
localparam logic [31:0] EXAMPLE_CODE31_1  = 32'h3DF7_FD5D;

localparam logic [31:0] EXAMPLE_CODE127_0 = 32'h7775_FDD4;
localparam logic [31:0] EXAMPLE_CODE127_1 = 32'h5FD7_D755;
localparam logic [31:0] EXAMPLE_CODE127_2 = 32'h7DD7_D55D;
localparam logic [31:0] EXAMPLE_CODE127_3 = 32'hD5FF_FDD7;
localparam logic [31:0] EXAMPLE_CODE127_4 = 32'h7DD5_55FD;
localparam logic [31:0] EXAMPLE_CODE127_5 = 32'hDFFD_7DD7;
localparam logic [31:0] EXAMPLE_CODE127_6 = 32'hFF7D_7D5F;
localparam logic [31:0] EXAMPLE_CODE127_7 = 32'h3DD5_F777;

localparam logic [31:0] EXAMPLE_SFD8      = 32'h0000_F473;
localparam logic [31:0] EXAMPLE_SFD16     = 32'hD3C5_C74F;
