// ============================================================================
// nvu_code_defs.vh : channel coding constants
// ============================================================================
// Included inside module bodies after nvu_params.vh, localparams only.

// ----------------------------------------------------------------------------
// CRC-16
// ----------------------------------------------------------------------------
localparam integer NVU_CRC_W          = 16;
localparam [15:0]  NVU_CRC_POLY_REV   = 16'h8408;

// ----------------------------------------------------------------------------
// GF(2^6) and RS(63,55)
// ----------------------------------------------------------------------------
localparam integer NVU_GF_W           = 6;
localparam [6:0]   NVU_GF_POLY        = 7'h43;
localparam integer NVU_RS_N           = 63;
localparam integer NVU_RS_K           = 55;
localparam integer NVU_RS_PAR         = 8;
localparam integer NVU_RS_T           = 4;
localparam integer NVU_RS_POS_W       = 6;
localparam integer NVU_RS_NERR_W      = 3;

// Generator g(x) = (x - a^1) ... (x - a^8), coefficient of x^j at [6j +: 6], x^8 implied
localparam [47:0]  NVU_RS_GEN         = {6'd55, 6'd61, 6'd37, 6'd48, 6'd47, 6'd20, 6'd6, 6'd22};

// ----------------------------------------------------------------------------
// Convolutional code, K = 7, generators 133 and 171
// ----------------------------------------------------------------------------
localparam integer NVU_CONV_MEM       = 6;
localparam integer NVU_CONV_STATES    = 64;
localparam integer NVU_CONV_TAIL      = 6;

// ----------------------------------------------------------------------------
// PHR and data symbols
// ----------------------------------------------------------------------------
localparam integer NVU_PHR_BITS       = 32;
localparam integer NVU_PHR_HDR_BITS   = 16;
localparam integer NVU_PHR_SYMS       = NVU_PHR_BITS + NVU_CONV_TAIL;
localparam integer NVU_OCTETS_W       = 11;
localparam integer NVU_CHIPS_MAX      = 16;
localparam integer NVU_SCR_W          = 15;
localparam integer NVU_SCR_TAP        = 14;

// ----------------------------------------------------------------------------
// Viterbi decoder
// ----------------------------------------------------------------------------
// Soft inputs are signed, positive favours a coded 1, zero is an erasure
localparam integer NVU_VIT_SOFT_W     = 4;
localparam integer NVU_VIT_BM_W       = 6;
localparam integer NVU_VIT_PM_W       = 11;
localparam integer NVU_VIT_PM_INIT    = 128;

// Trace-back commits NVU_VIT_BLK bits after NVU_VIT_DEPTH steps of convergence
localparam integer NVU_VIT_BLK        = 48;
localparam integer NVU_VIT_DEPTH      = 40;
localparam integer NVU_VIT_SPAN       = NVU_VIT_BLK + NVU_VIT_DEPTH;
localparam integer NVU_VIT_IDX_W      = 8;
localparam integer NVU_VIT_MEM_DEPTH  = 256;
localparam integer NVU_VIT_STEP_W     = 7;
localparam integer NVU_VIT_BEST_LAT   = 4;

// ----------------------------------------------------------------------------
// RS decoder
// ----------------------------------------------------------------------------
localparam integer NVU_RS_SLOTS       = 4;
localparam integer NVU_RS_SLOT_W      = 2;
localparam integer NVU_RS_MEM_DEPTH   = NVU_RS_SLOTS * 64;
localparam integer NVU_RS_MEM_AW      = NVU_RS_SLOT_W + NVU_RS_POS_W;
localparam integer NVU_RS_LAMBDA      = 2 * NVU_RS_T + 1;
localparam integer NVU_RS_OMEGA       = NVU_RS_T;
localparam integer NVU_RS_CHIEN_LAT   = 3;
