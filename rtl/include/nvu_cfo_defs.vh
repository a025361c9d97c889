// ============================================================================
// nvu_cfo_defs.vh : offset tracker widths, constants and states
// ============================================================================
// Included inside module bodies after nvu_params.vh, localparams only.

// ----------------------------------------------------------------------------
// CORDIC
// ----------------------------------------------------------------------------
localparam integer NVU_CFO_IN_W        = 28;
localparam integer NVU_CFO_XY_W        = 30;
localparam integer NVU_CFO_Z_W         = 20;
localparam integer NVU_CFO_ANG_W       = 16;
localparam integer NVU_CFO_MAG_W       = 29;
localparam integer NVU_CFO_ITER        = 16;
localparam integer NVU_CFO_CORDIC_LAT  = 18;

// ----------------------------------------------------------------------------
// Coarse estimate and loop
// ----------------------------------------------------------------------------
localparam integer NVU_CFO_COARSE_W    = 4;
localparam integer NVU_CFO_COARSE_MIN  = 4;
localparam integer NVU_CFO_SETTLE_CYC  = 80;
localparam integer NVU_CFO_SETTLE_W    = 7;
localparam integer NVU_CFO_PROJ_W      = 24;
localparam integer NVU_CFO_RECIP_W     = 19;
localparam integer NVU_CFO_PROD_W      = NVU_CFO_ANG_W + NVU_CFO_RECIP_W + 1;
localparam integer NVU_CFO_FERR_W      = NVU_CFO_PROD_W - 16;
localparam integer NVU_CFO_INT_W       = 26;
localparam integer NVU_CFO_GEAR_UPD    = 8;
localparam integer NVU_CFO_GEAR_MAX    = 12;
localparam integer NVU_CFO_GEAR_W      = 4;
localparam integer NVU_CFO_UPD_W       = 15;
localparam integer NVU_CFO_BLK_W       = 4;

// Fixed shifts of the first updates in the 31-chip modes
localparam integer NVU_CFO_WIDE_UPD    = 4;
localparam [4:0]   NVU_CFO_WIDE_SP0    = 5'd0;
localparam [4:0]   NVU_CFO_WIDE_SI0    = 5'd0;
localparam [4:0]   NVU_CFO_WIDE_SP     = 5'd1;
localparam [4:0]   NVU_CFO_WIDE_SI     = 5'd2;

// Gear ladder of blocks and STS sums, shifts of gear 0 and steps per gear
localparam [4:0]   NVU_CFO_GEAR0_SP    = 5'd1;
localparam [4:0]   NVU_CFO_GEAR0_SI    = 5'd3;
localparam [4:0]   NVU_CFO_GEAR_SP_UP  = 5'd1;
localparam [4:0]   NVU_CFO_GEAR_SI_UP  = 5'd2;

// Bounds of the last gear, taken from KP and KI
localparam [3:0]   NVU_CFO_LAST_SP_MIN = 4'd2;
localparam [3:0]   NVU_CFO_LAST_SI_MIN = 4'd4;
localparam [3:0]   NVU_CFO_LAST_GAP    = 4'd2;

// Shifts of every data phase update, whatever KP and KI
localparam [4:0]   NVU_CFO_DATA_SP     = 5'd3;
localparam [4:0]   NVU_CFO_DATA_SI     = 5'd7;

// Reciprocals of one symbol (RS) and one block (RB), round(2^24 / length)
localparam [18:0]  NVU_CFO_RS_62       = 19'd270600;
localparam [18:0]  NVU_CFO_RS_124      = 19'd135300;
localparam [18:0]  NVU_CFO_RS_254      = 19'd66052;
localparam [18:0]  NVU_CFO_RS_508      = 19'd33026;
localparam [18:0]  NVU_CFO_RB_496      = 19'd33825;
localparam [18:0]  NVU_CFO_RB_508      = 19'd33026;
localparam [18:0]  NVU_CFO_RB_STS      = 19'd16384;
localparam [18:0]  NVU_CFO_RB_DEM      = 19'd32768;

// DIFF projections K of the coarse sum
localparam [3:0]   NVU_CFO_K_62        = 4'd12;
localparam [3:0]   NVU_CFO_K_124       = 4'd6;
localparam [3:0]   NVU_CFO_K_254       = 4'd4;
localparam [3:0]   NVU_CFO_K_508       = 4'd4;
localparam [3:0]   NVU_CFO_K_SHORT     = 4'd4;
localparam [NVU_PSR_W-1:0] NVU_CFO_K_PSR_MIN = 64;

// ----------------------------------------------------------------------------
// CFO_CFG fields and defaults
// ----------------------------------------------------------------------------
localparam integer NVU_CFO_SCALE_W     = 16;
localparam integer NVU_CFO_SHIFT_W     = 4;
localparam [15:0]  NVU_CFO_SCALE_DEF   = 16'd19231;
localparam [3:0]   NVU_CFO_KP_DEF      = 4'd3;
localparam [3:0]   NVU_CFO_KI_DEF      = 4'd7;

// ----------------------------------------------------------------------------
// ppm, drift and residual
// ----------------------------------------------------------------------------
localparam integer NVU_CFO_PPM_W       = 32;
localparam integer NVU_CFO_PPM_SHIFT   = 6;
localparam [14:0]  NVU_CFO_DRIFT_K     = 15'd17180;
localparam integer NVU_CFO_DRIFT_SHIFT = 20;
localparam integer NVU_CFO_RATE_W      = 28;
localparam integer NVU_CFO_RES_W       = 32;
localparam integer NVU_CFO_RES_FRAC    = 20;
localparam integer NVU_CFO_SLIP_HOLD   = NVU_SLIP_MIN_CYC - 1;
localparam integer NVU_CFO_MARGIN      = 8;
localparam integer NVU_CFO_HOLD_W      = 8;
localparam integer NVU_CFO_SLIP_CNT_W  = 16;

// ----------------------------------------------------------------------------
// Delayed residual and statistics
// ----------------------------------------------------------------------------
localparam integer NVU_CFO_VAL_W       = 16;
localparam integer NVU_CFO_RAM_DEPTH   = 128;
localparam integer NVU_CFO_RAM_AW      = 7;
localparam integer NVU_CFO_CNT_W       = 20;
localparam integer NVU_CFO_SYM_CNT_W   = 7;
localparam integer NVU_CFO_SUM_W       = 36;
localparam integer NVU_CFO_DIV_STEPS   = 15;
localparam integer NVU_CFO_DIV_STEP_W  = 4;
localparam integer NVU_CFO_REP_W       = 16;
localparam integer NVU_CFO_SPAN_W      = 8;
localparam integer NVU_CFO_STS_CYC_W   = 13;
localparam integer NVU_CFO_SQ_W        = 31;
localparam integer NVU_CFO_SUM_SQ_W    = 51;
localparam integer NVU_CFO_SYM_SQ_W    = 37;
localparam integer NVU_CFO_STS_SQ_W    = 45;
localparam integer NVU_CFO_WT_SQ_W     = 52;
localparam [15:0]  NVU_CFO_SLIP_STEP   = 16'd2048;
localparam integer NVU_CFO_STS_GAP_CYC = NVU_STS_GAP / NVU_LANES;
localparam integer NVU_CFO_STS_PERIOD_CYC = (NVU_STS_GAP + NVU_STS_ACTIVE) / NVU_LANES;

// ----------------------------------------------------------------------------
// Smear width engine
// ----------------------------------------------------------------------------
localparam integer NVU_CFO_VAR_W       = 72;
localparam integer NVU_CFO_RAD_W       = 76;
localparam integer NVU_CFO_ROOT_W      = 38;
localparam integer NVU_CFO_WIDTH_DIGIT = 2;
localparam integer NVU_CFO_WIDTH_LAT   = 78;

// ----------------------------------------------------------------------------
// Unit states
// ----------------------------------------------------------------------------
localparam integer NVU_CFO_ST_W        = 3;
localparam [2:0]   NVU_CFO_IDLE        = 3'd0;
localparam [2:0]   NVU_CFO_COARSE      = 3'd1;
localparam [2:0]   NVU_CFO_CALC        = 3'd2;
localparam [2:0]   NVU_CFO_SETTLE      = 3'd3;
localparam [2:0]   NVU_CFO_TRACK       = 3'd4;

// ----------------------------------------------------------------------------
// Least-squares offset
// ----------------------------------------------------------------------------
localparam integer NVU_CFO_FIT_LAG      = 125;
localparam integer NVU_CFO_FIT_WAIT     = 64;
localparam integer NVU_CFO_FIT_FIFO     = 4;
localparam integer NVU_CFO_FIT_STAMP_W  = 8;
localparam integer NVU_CFO_FIT_CYC_W    = 20;
localparam integer NVU_CFO_FIT_T_W      = 16;
localparam integer NVU_CFO_FIT_CNT_W    = 13;
localparam integer NVU_CFO_FIT_ST_W     = 29;
localparam integer NVU_CFO_FIT_STT_W    = 45;
localparam integer NVU_CFO_FIT_SP_W     = 45;
localparam integer NVU_CFO_FIT_STP_W    = 61;
localparam integer NVU_CFO_FIT_THETA_W  = 40;
localparam integer NVU_CFO_FIT_PSI_W    = 32;
localparam integer NVU_CFO_FIT_WT_W     = 16;
localparam integer NVU_CFO_FIT_WT_SHIFT = 15;
localparam integer NVU_CFO_FIT_TPL_MAX  = 64;
localparam integer NVU_CFO_FIT_TPL_W    = 7;
localparam integer NVU_CFO_FIT_WIDE_W   = 76;
localparam integer NVU_CFO_FIT_ACC_W    = 92;
localparam integer NVU_CFO_FIT_NUM_W    = 89;
localparam integer NVU_CFO_FIT_DEN_W    = 73;
localparam integer NVU_CFO_FIT_QUO_W    = 31;
localparam integer NVU_CFO_FIT_QSHIFT   = 9;
localparam integer NVU_CFO_FIT_PPM_SHIFT = 14;

// Fit engine operations, issued in code order within each group
localparam integer NVU_CFO_OP_W           = 5;
localparam [4:0]   NVU_CFO_OP_CORR        = 5'd0;
localparam [4:0]   NVU_CFO_OP_ALPHA       = 5'd1;
localparam [4:0]   NVU_CFO_OP_TT          = 5'd2;
localparam [4:0]   NVU_CFO_OP_TP          = 5'd3;
localparam [4:0]   NVU_CFO_OP_NUM0_TP     = 5'd4;
localparam [4:0]   NVU_CFO_OP_NUM0_LOW    = 5'd5;
localparam [4:0]   NVU_CFO_OP_NUM0_HIGH   = 5'd6;
localparam [4:0]   NVU_CFO_OP_DEN0_TT     = 5'd7;
localparam [4:0]   NVU_CFO_OP_DEN0_LOW    = 5'd8;
localparam [4:0]   NVU_CFO_OP_DEN0_HIGH   = 5'd9;
localparam [4:0]   NVU_CFO_OP_NUM1_TP     = 5'd10;
localparam [4:0]   NVU_CFO_OP_NUM1_LOW    = 5'd11;
localparam [4:0]   NVU_CFO_OP_NUM1_HIGH   = 5'd12;
localparam [4:0]   NVU_CFO_OP_DEN1_TT     = 5'd13;
localparam [4:0]   NVU_CFO_OP_DEN1_LOW    = 5'd14;
localparam [4:0]   NVU_CFO_OP_DEN1_HIGH   = 5'd15;
localparam [4:0]   NVU_CFO_OP_POOL_NUM0   = 5'd16;
localparam [4:0]   NVU_CFO_OP_POOL_NUM1   = 5'd17;
localparam [4:0]   NVU_CFO_OP_POOL_DEN0   = 5'd18;
localparam [4:0]   NVU_CFO_OP_POOL_DEN1   = 5'd19;
localparam [4:0]   NVU_CFO_OP_PPM         = 5'd20;
localparam [4:0]   NVU_CFO_OP_NONE        = 5'd31;

// ----------------------------------------------------------------------------
// Drift terms from the fitted slope
// ----------------------------------------------------------------------------
localparam integer NVU_CFO_DRIFT_ST_W   = 40;
localparam integer NVU_CFO_DRIFT_SK_W   = 36;
localparam integer NVU_CFO_DRIFT_RATE_W = 28;
localparam integer NVU_CFO_DRIFT_A_W    = 44;
localparam integer NVU_CFO_DRIFT_B_W    = 40;
localparam integer NVU_CFO_DRIFT_X_W    = 72;
localparam integer NVU_CFO_DRIFT_SLIP   = 27;
localparam integer NVU_CFO_DRIFT_LAT    = 64;
localparam integer NVU_CFO_DRIFT_STEPS  = NVU_TS_DRIFT_W - 1;
localparam integer NVU_CFO_DRIFT_FINE   = NVU_CFO_DRIFT_SHIFT - NVU_TS_XFRAC;
