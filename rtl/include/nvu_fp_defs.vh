// ============================================================================
// nvu_fp_defs.vh : first-path unit widths and constants
// ============================================================================
// Included inside module bodies after nvu_params.vh, localparams only.

// ----------------------------------------------------------------------------
// Magnitude
// ----------------------------------------------------------------------------
localparam integer NVU_FP_MAG_W       = 24;
localparam integer NVU_FP_MAG_LAT     = 3;

// ----------------------------------------------------------------------------
// Window and noise taps
// ----------------------------------------------------------------------------
localparam integer NVU_FP_WIN_TAPS    = 32;
localparam integer NVU_FP_SLOT_W      = 5;
localparam integer NVU_FP_WIN_MAG_W   = NVU_FP_WIN_TAPS * NVU_FP_MAG_W;
localparam integer NVU_FP_POS_W       = 11;
localparam [10:0]  NVU_FP_WIN_PRE     = 11'd24;
localparam integer NVU_FP_NLOG_W      = 3;
localparam integer NVU_FP_NLOG_MAX    = 7;
localparam integer NVU_FP_NSUM_W      = NVU_FP_MAG_W + NVU_FP_NLOG_MAX;

// ----------------------------------------------------------------------------
// Thresholds
// ----------------------------------------------------------------------------
localparam integer NVU_FP_CFG_W       = 8;
localparam integer NVU_FP_NOISE_FRAC  = 4;
localparam integer NVU_FP_PEAK_FRAC   = 8;
localparam integer NVU_FP_PROD_W      = NVU_FP_MAG_W + NVU_FP_CFG_W;
localparam integer NVU_FP_THR_W       = NVU_FP_PROD_W - NVU_FP_NOISE_FRAC;

// ----------------------------------------------------------------------------
// Results
// ----------------------------------------------------------------------------
localparam integer NVU_FP_INDEX_W     = 16;
localparam integer NVU_FP_LATENCY     = 10;
