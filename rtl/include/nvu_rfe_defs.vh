// ============================================================================
// nvu_rfe_defs.vh : receive front end constants
// ============================================================================
// Included inside module bodies after nvu_params.vh.

// ----------------------------------------------------------------------------
// Pipeline and AFE
// ----------------------------------------------------------------------------
localparam integer NVU_RFE_LAT      = 5;
localparam integer NVU_AFE_GAIN_LAT = 4;
localparam integer NVU_RFE_STEP_DLY = NVU_AFE_GAIN_LAT + NVU_RFE_LAT;

// ----------------------------------------------------------------------------
// Delayed stream for the frame-timing consumers
// ----------------------------------------------------------------------------
localparam integer NVU_RFE_DLY_CYC   = 96;
localparam integer NVU_RFE_DLY_WORDS = 128;
localparam integer NVU_RFE_DLY_AW    = 7;
localparam integer NVU_RFE_DLY_CNT_W = 7;

// ----------------------------------------------------------------------------
// AGC
// ----------------------------------------------------------------------------
localparam integer NVU_AGC_WIN      = 64;
localparam integer NVU_AGC_WIN_W    = 6;
localparam integer NVU_AGC_HOLD     = 8;
localparam integer NVU_AGC_HOLD_W   = 4;
localparam integer NVU_AGC_LVL_W    = 8;
localparam integer NVU_AGC_GAIN_RST = 16;
localparam integer NVU_AGC_GAIN_MAX = 31;
localparam integer NVU_GAIN_DELTA_W = 3;
localparam integer NVU_CLIP_LANE_W  = 4;

// ----------------------------------------------------------------------------
// DC loop
// ----------------------------------------------------------------------------
localparam integer NVU_DC_FRAC      = 18;
localparam integer NVU_DC_ACC_W     = 27;
localparam integer NVU_DC_PAIR_W    = 12;
localparam integer NVU_DC_SUM_W     = 13;
localparam integer NVU_DC_INC_W     = 28;
localparam integer NVU_DC_INC_SHIFT = 15;

// ----------------------------------------------------------------------------
// Rotator
// ----------------------------------------------------------------------------
localparam integer NVU_ROT_AW       = 8;
localparam integer NVU_ROT_CW       = 10;
localparam integer NVU_ROT_TAB_W    = 9;
localparam integer NVU_ROT_IDX_W    = 7;
localparam integer NVU_ROT_AMP      = 511;
localparam integer NVU_ROT_PROD_W   = 19;
localparam integer NVU_ROT_SUM_W    = 20;
localparam integer NVU_ROT_SHIFT    = 9;
