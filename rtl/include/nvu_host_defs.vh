// ============================================================================
// nvu_host_defs.vh : register file result fields and widths
// ============================================================================
// Included inside module bodies after nvu_params.vh and nvu_regs.vh, localparams only.

// ----------------------------------------------------------------------------
// Statistics inputs
// ----------------------------------------------------------------------------
localparam integer NVU_HOST_KEY_W       = 128;
localparam integer NVU_HOST_AMP_W       = 24;
localparam integer NVU_HOST_INDEX_W     = 16;
localparam integer NVU_HOST_PDOA_W      = 16;
localparam integer NVU_HOST_PPM_W       = 32;
localparam integer NVU_HOST_SLIP_W      = 16;
localparam integer NVU_HOST_STEP_W      = 8;
localparam integer NVU_HOST_RX_LEN_W    = 10;
localparam integer NVU_HOST_RS_FIXED_W  = 11;
localparam integer NVU_HOST_STAT_DLY    = 4;

// ----------------------------------------------------------------------------
// Result register layout
// ----------------------------------------------------------------------------
localparam integer NVU_HOST_TS_HI_W     = NVU_TIME_W - NVU_APB_DW;
