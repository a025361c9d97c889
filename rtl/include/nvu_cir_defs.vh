// ============================================================================
// nvu_cir_defs.vh : CIR unit widths, modes and states
// ============================================================================
// Included inside module bodies after nvu_params.vh.

// ----------------------------------------------------------------------------
// Control states
// ----------------------------------------------------------------------------
localparam integer NVU_CIR_ST_W       = 3;
localparam [2:0]   NVU_CIR_ST_IDLE    = 3'd0;
localparam [2:0]   NVU_CIR_ST_ARM     = 3'd1;
localparam [2:0]   NVU_CIR_ST_RUN     = 3'd2;
localparam [2:0]   NVU_CIR_ST_DRAIN   = 3'd3;
localparam [2:0]   NVU_CIR_ST_DSP     = 3'd4;

// ----------------------------------------------------------------------------
// Mode dimensions
// ----------------------------------------------------------------------------
localparam [9:0]   NVU_CIR_S_SHORT    = 10'd248;
localparam [9:0]   NVU_CIR_S_LONG     = 10'd1016;
localparam [8:0]   NVU_CIR_N_L4_SHORT = 9'd124;
localparam [8:0]   NVU_CIR_N_L4_LONG  = 9'd508;
localparam [8:0]   NVU_CIR_N_L2_SHORT = 9'd62;
localparam [8:0]   NVU_CIR_N_L2_LONG  = 9'd254;
localparam integer NVU_CIR_LC_SHORT   = 31;
localparam integer NVU_CIR_LC_LONG    = 127;

// ----------------------------------------------------------------------------
// Accumulation
// ----------------------------------------------------------------------------
localparam integer NVU_CIR_ENT_W      = 10;
localparam integer NVU_CIR_POS_W      = 12;
localparam integer NVU_CIR_OFF_W      = 5;
localparam integer NVU_CIR_OPV_W      = 12;
localparam integer NVU_CIR_WORD_W     = 2 * NVU_CIR_W;
localparam integer NVU_CIR_GAP_W      = 9;
localparam [12:0]  NVU_CIR_CNT_MAX    = 13'd8191;

// ----------------------------------------------------------------------------
// Despreader
// ----------------------------------------------------------------------------
localparam integer NVU_CIR_FOLD_W     = 26;
localparam integer NVU_CIR_H_W        = 34;
localparam integer NVU_CIR_ACCS       = 32;
localparam integer NVU_CIR_SLOTS      = 8;
localparam integer NVU_CIR_BLOCK_W    = 4;
localparam integer NVU_CIR_GROUP_W    = 6;
localparam integer NVU_CIR_SHIFT_W    = 4;
localparam integer NVU_CIR_CODE_POS   = 7;
