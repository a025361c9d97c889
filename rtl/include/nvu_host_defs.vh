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
localparam integer NVU_HOST_STAT_DLY    = 4;

// ----------------------------------------------------------------------------
// Result register fields
// ----------------------------------------------------------------------------
localparam integer NVU_HOST_TS_HI_W     = NVU_TIME_W - NVU_APB_DW;
localparam integer NVU_ACC_SKIP_LSB     = 16;
localparam integer NVU_AGC_GAIN1_LSB    = 8;
localparam integer NVU_AGC_STEPS_LSB    = 16;
localparam integer NVU_CLIP_CHAIN1_LSB  = 16;
localparam integer NVU_CIR_STAT_STS     = 2;
localparam integer NVU_RX_INFO_RATE     = 16;
localparam integer NVU_RX_INFO_PHR      = 17;
