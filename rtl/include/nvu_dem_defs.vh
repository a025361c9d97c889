// ============================================================================
// nvu_dem_defs.vh : data demodulator widths, constants and states
// ============================================================================
// Included inside module bodies after nvu_params.vh, localparams only.

// ----------------------------------------------------------------------------
// Replay buffer
// ----------------------------------------------------------------------------
localparam integer NVU_DEM_BUF_DEPTH   = 256;
localparam integer NVU_DEM_BUF_AW      = 8;
localparam integer NVU_DEM_LAG_PHR     = 24;
localparam integer NVU_DEM_LAG_PAY     = 240;
localparam integer NVU_DEM_HIST_CYC    = 5;

// ----------------------------------------------------------------------------
// Rake fingers
// ----------------------------------------------------------------------------
localparam integer NVU_DEM_FINGERS     = 4;
localparam integer NVU_DEM_TPL_TAPS    = 32;
localparam integer NVU_DEM_TPL_W       = 18;
localparam integer NVU_DEM_TMAG_W      = 19;
localparam integer NVU_DEM_WGT_W       = 8;
localparam integer NVU_DEM_SHIFT_W     = 4;
localparam [3:0]   NVU_DEM_WGT_TOP     = 4'd6;

// ----------------------------------------------------------------------------
// Weight renewal
// ----------------------------------------------------------------------------
localparam integer NVU_DEM_RES_W       = 16;
localparam integer NVU_DEM_SLIPS_W     = 2;
localparam integer NVU_DEM_DISP_W      = 9;
localparam integer NVU_DEM_DISP_MAX    = 255;
localparam integer NVU_DEM_DISP_MIN    = -256;
localparam integer NVU_DEM_RENEW_STEP  = 16;
localparam integer NVU_DEM_SETS        = 3;
localparam integer NVU_DEM_ITAPS       = 4;
localparam integer NVU_DEM_PHASE16_W   = 4;
localparam integer NVU_DEM_COEF_W      = 10;
localparam integer NVU_DEM_COEF_SHIFT  = 8;
localparam integer NVU_DEM_IPROD_W     = NVU_DEM_TPL_W + NVU_DEM_COEF_W;
localparam integer NVU_DEM_IACC_W      = 27;

// ----------------------------------------------------------------------------
// Despreading and combining
// ----------------------------------------------------------------------------
localparam integer NVU_DEM_PART_W      = 15;
localparam integer NVU_DEM_PROD_W      = NVU_DEM_PART_W + NVU_DEM_WGT_W;
localparam integer NVU_DEM_Y_W         = 26;
localparam integer NVU_DEM_AVG_W       = 26;
localparam integer NVU_DEM_AVG_SHIFT   = 3;
localparam integer NVU_DEM_SOFT_W      = 4;
localparam integer NVU_DEM_SOFT_MAX    = 7;
localparam integer NVU_DEM_SOFT_LOG2   = 2;
localparam integer NVU_DEM_PHASE_W     = 16;
localparam integer NVU_DEM_PHASE_LOG2  = 10;

// ----------------------------------------------------------------------------
// Symbol geometry in samples
// ----------------------------------------------------------------------------
localparam integer NVU_DEM_PHR_SYMS    = 38;
localparam integer NVU_DEM_PHR_BITS    = 32;
localparam integer NVU_DEM_PHR_SPAN    = 2432;
localparam integer NVU_DEM_STS_SEG     = NVU_STS_GAP + NVU_STS_ACTIVE;
localparam integer NVU_DEM_TAIL        = 6;
localparam integer NVU_DEM_SYMCNT_W    = 14;
localparam integer NVU_DEM_CHIPS_MAX   = 16;

// ----------------------------------------------------------------------------
// Payload framing
// ----------------------------------------------------------------------------
localparam integer NVU_DEM_LEN_W       = 10;
localparam integer NVU_DEM_OCT_W       = 11;
localparam integer NVU_DEM_RS_SYM_W    = 6;
localparam integer NVU_DEM_RS_K        = 55;
localparam integer NVU_DEM_RS_PARITY   = 8;
localparam integer NVU_DEM_RS_N        = 63;
localparam integer NVU_DEM_RS_DCNT_W   = 11;
localparam integer NVU_DEM_RS_ERR_W    = 3;
localparam integer NVU_DEM_CRC_W       = 16;

// Constant reciprocals, exact over the LEN range (ceil of x/3 and of x/55)
localparam integer NVU_DEM_RECIP3      = 43691;
localparam integer NVU_DEM_RECIP3_SH   = 17;
localparam integer NVU_DEM_RECIP55     = 1192;
localparam integer NVU_DEM_RECIP55_SH  = 16;

// ----------------------------------------------------------------------------
// Control states
// ----------------------------------------------------------------------------
localparam integer NVU_DEM_ST_W        = 3;
localparam [2:0]   NVU_DEM_ST_IDLE     = 3'd0;
localparam [2:0]   NVU_DEM_ST_SCAN     = 3'd1;
localparam [2:0]   NVU_DEM_ST_PHR      = 3'd2;
localparam [2:0]   NVU_DEM_ST_DECODE   = 3'd3;
localparam [2:0]   NVU_DEM_ST_PAY      = 3'd4;
localparam [2:0]   NVU_DEM_ST_DRAIN    = 3'd5;
