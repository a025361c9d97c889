// ============================================================================
// nvu_acq_defs.vh : acquisition constants
// ============================================================================
// Included inside module bodies after nvu_params.vh.

// ----------------------------------------------------------------------------
// Requantizer and correlator
// ----------------------------------------------------------------------------
localparam integer NVU_ACQ_Q_W       = 5;
localparam integer NVU_ACQ_Q_MAX     = 15;
localparam integer NVU_ACQ_Q_SHIFT   = 4;
localparam integer NVU_ACQ_WIN_CYC   = 64;
localparam integer NVU_ACQ_RUN_W     = 7;
localparam integer NVU_ACQ_TERMS     = 128;
localparam integer NVU_ACQ_SUM_W     = 12;
localparam integer NVU_ACQ_CORR_LAT  = 68;
localparam integer NVU_ACQ_TREE_LAT  = 4;

// ----------------------------------------------------------------------------
// Slot statistics
// ----------------------------------------------------------------------------
localparam integer NVU_ACQ_SLOT_W    = 7;
localparam integer NVU_ACQ_MAG_W     = 12;
localparam integer NVU_ACQ_PAIR_W    = 13;
localparam integer NVU_ACQ_VAL_W     = 14;
localparam integer NVU_ACQ_STAT_W    = 18;
localparam integer NVU_ACQ_GROUPS    = 4;
localparam integer NVU_ACQ_LC_SHORT  = 31;
localparam integer NVU_ACQ_LC_LONG   = 127;

// ----------------------------------------------------------------------------
// Noise estimate and detection
// ----------------------------------------------------------------------------
localparam integer NVU_ACQ_NOISE_W   = 24;
localparam integer NVU_ACQ_LHS_W     = 29;
localparam integer NVU_ACQ_RHS_W     = 32;
localparam integer NVU_ACQ_EMA_SHIFT = 2;
localparam integer NVU_ACQ_DIRTY     = 69;
localparam integer NVU_ACQ_DIRTY_W   = 7;
localparam integer NVU_ACQ_SCALE_W   = 11;
localparam integer NVU_ACQ_SCALE_SH  = 9;
localparam integer NVU_ACQ_DET_LAT   = 75;
