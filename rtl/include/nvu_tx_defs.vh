// ============================================================================
// nvu_tx_defs.vh : transmitter lengths and states
// ============================================================================
// Included inside module bodies after nvu_params.vh.

// ----------------------------------------------------------------------------
// Symbol length N = Lc x L, samples
// ----------------------------------------------------------------------------
localparam [NVU_SYM_W-1:0] NVU_TX_N_C31_L4  = 9'd124;
localparam [NVU_SYM_W-1:0] NVU_TX_N_C127_L4 = 9'd508;
localparam [NVU_SYM_W-1:0] NVU_TX_N_C31_L2  = 9'd62;
localparam [NVU_SYM_W-1:0] NVU_TX_N_C127_L2 = 9'd254;

// ----------------------------------------------------------------------------
// SFD and STS lengths
// ----------------------------------------------------------------------------
localparam [NVU_PSR_W-1:0] NVU_TX_SFD_SHORT = 8;
localparam [NVU_PSR_W-1:0] NVU_TX_SFD_LONG  = 16;
localparam integer NVU_TX_SFD_IDX_W  = 4;
localparam integer NVU_TX_ELEM_W     = 7;

// STS part after the RMARKER, whole cycles
localparam integer NVU_TX_TAIL_W      = 15;
localparam integer NVU_TX_STS_GAP_CYC = NVU_STS_GAP / NVU_LANES;
localparam integer NVU_TX_STS_SEG_CYC = (NVU_STS_GAP + NVU_STS_ACTIVE) / NVU_LANES;

localparam integer NVU_TX_TAIL_ONE    = NVU_TX_STS_SEG_CYC + NVU_TX_STS_GAP_CYC;
localparam integer NVU_TX_TAIL_TWO    = 2 * NVU_TX_STS_SEG_CYC + NVU_TX_STS_GAP_CYC;
localparam integer NVU_TX_TAIL_FOUR   = 4 * NVU_TX_STS_SEG_CYC + NVU_TX_STS_GAP_CYC;

// ----------------------------------------------------------------------------
// Frame states
// ----------------------------------------------------------------------------
localparam integer NVU_TX_ST_W        = 2;
localparam [1:0]   NVU_TX_ST_IDLE     = 2'd0;
localparam [1:0]   NVU_TX_ST_SHR      = 2'd1;
localparam [1:0]   NVU_TX_ST_TAIL     = 2'd2;
localparam [1:0]   NVU_TX_ST_DONE     = 2'd3;

// ----------------------------------------------------------------------------
// STS placement, samples from the start of the active part
// ----------------------------------------------------------------------------
// The segment counter moves on halfway through the next gap.
localparam integer NVU_TX_STS_POS_W   = 18;
localparam integer NVU_TX_STS_SEG_LEN = NVU_STS_GAP + NVU_STS_ACTIVE;
localparam integer NVU_TX_STS_SWITCH  = NVU_STS_ACTIVE + NVU_STS_GAP / 2;
localparam integer NVU_TX_STS_LEAD    = NVU_LANES - NVU_STS_GAP;
