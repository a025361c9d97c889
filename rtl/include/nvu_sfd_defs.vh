// ============================================================================
// nvu_sfd_defs.vh : SFD unit widths, constants and states
// ============================================================================
// Included inside module bodies after nvu_params.vh, localparams only.

// ----------------------------------------------------------------------------
// Window
// ----------------------------------------------------------------------------
localparam integer NVU_SFD_TAPS       = 32;
localparam integer NVU_SFD_TAP_AW     = 5;
localparam integer NVU_SFD_CHUNK_AW   = 2;
localparam integer NVU_SFD_PRE        = 16;
localparam integer NVU_SFD_SEEK_LEAD  = 2;
localparam integer NVU_SFD_ACC_LEAD   = 4;
localparam integer NVU_SFD_IDX_W      = 16;

// Symbol lengths N
localparam integer NVU_SFD_N_W        = 9;
localparam [8:0]   NVU_SFD_N_L4_SHORT = 9'd124;
localparam [8:0]   NVU_SFD_N_L4_LONG  = 9'd508;
localparam [8:0]   NVU_SFD_N_L2_SHORT = 9'd62;
localparam [8:0]   NVU_SFD_N_L2_LONG  = 9'd254;

// ----------------------------------------------------------------------------
// Template and projection arithmetic
// ----------------------------------------------------------------------------
localparam integer NVU_SFD_TPL_MAX    = 64;
localparam integer NVU_SFD_CNT_W      = 7;
localparam integer NVU_SFD_TPL_W      = 18;
localparam integer NVU_SFD_PROD_W     = 30;
localparam integer NVU_SFD_SQ_W       = 24;
localparam integer NVU_SFD_CSUM_W     = 34;
localparam integer NVU_SFD_CSQ_W      = 27;
localparam integer NVU_SFD_P_W        = 36;
localparam integer NVU_SFD_WSQ_W      = 29;
localparam integer NVU_SFD_E_W        = 41;
localparam integer NVU_SFD_Q_W        = 35;
localparam integer NVU_SFD_NP_W       = 43;
localparam integer NVU_SFD_Z_W        = 52;
localparam integer NVU_SFD_THR_W      = 49;
localparam integer NVU_SFD_PROJ_SHIFT = 8;
localparam integer NVU_SFD_PROJ_W     = 24;

// Taps of a DIFF projection
localparam integer NVU_SFD_DIFF_LO    = 14;
localparam integer NVU_SFD_DIFF_HI    = 21;

// Drift lead of the first window, span (M + 7) N + 192 in 1/16 cycle
localparam integer NVU_SFD_LEAD_SYMS  = 7;
localparam integer NVU_SFD_LEAD_FIX   = 192;
localparam integer NVU_SFD_SPAN_W     = 15;
localparam integer NVU_SFD_LEAD_CUT   = 8;
localparam integer NVU_SFD_LEAD_SHIFT = 23;
localparam integer NVU_SFD_LEAD_MAX   = 7;

// Soft commit sum and threshold
localparam integer NVU_SFD_TERM_W     = 44;
localparam integer NVU_SFD_YSUM_W     = 48;
localparam integer NVU_SFD_SCALE_W    = 12;
localparam integer NVU_SFD_STHR_W     = 53;
localparam integer NVU_SFD_SCMP_W     = 57;
localparam integer NVU_SFD_SOFT_HIST  = 14;
localparam integer NVU_SFD_SOFT_LAT   = 2;

// Soft term kinds, per table element
localparam integer NVU_SFD_WT_W       = 2;
localparam [1:0]   NVU_SFD_WT_NONE    = 2'b00;
localparam [1:0]   NVU_SFD_WT_POS     = 2'b01;
localparam [1:0]   NVU_SFD_WT_ABS     = 2'b10;
localparam [1:0]   NVU_SFD_WT_NEG     = 2'b11;

// Template update modes
localparam integer NVU_SFD_MODE_W     = 2;
localparam [1:0]   NVU_SFD_MODE_DIFF  = 2'd0;
localparam [1:0]   NVU_SFD_MODE_FIRST = 2'd1;
localparam [1:0]   NVU_SFD_MODE_ADD   = 2'd2;
localparam [1:0]   NVU_SFD_MODE_HOLD  = 2'd3;

// Confirm guard, unsigned Q.8 of the template energy
localparam integer NVU_SFD_CONF_FRAC  = 32;
localparam integer NVU_SFD_PRE_FRAC   = 64;
localparam integer NVU_SFD_ALIGN_GAP  = 512;
localparam integer NVU_SFD_GAP_W      = 10;

// ----------------------------------------------------------------------------
// Detection check
// ----------------------------------------------------------------------------
localparam [7:0]   NVU_SFD_DET_FACTOR_DEF = 8'd131;
localparam [7:0]   NVU_SFD_DET_SYMS_DEF   = 8'd7;
localparam [7:0]   NVU_SFD_DET_SYMS_MIN   = 8'd2;
localparam integer NVU_SFD_DET_QUIET      = 4;
localparam integer NVU_SFD_DET_OTHERS     = 30;
localparam integer NVU_SFD_RECENTRE_MAX   = 1;
localparam integer NVU_SFD_DET_AGAIN_MAX  = 32;
localparam integer NVU_SFD_DET_LANES      = 4;
localparam integer NVU_SFD_DET_STEPS      = 8;
localparam integer NVU_SFD_DET_STEP_AW    = 3;
localparam integer NVU_SFD_DET_POW_W      = 36;
localparam integer NVU_SFD_DET_PAIR_W     = 37;
localparam integer NVU_SFD_DET_V_W        = 42;
localparam integer NVU_SFD_DET_FV_W       = 50;
localparam integer NVU_SFD_DET_CMP_W      = 52;

// ----------------------------------------------------------------------------
// SFD_CFG defaults, used where the field is zero
// ----------------------------------------------------------------------------
localparam [7:0]   NVU_SFD_END_DEF    = 8'd128;
localparam [7:0]   NVU_SFD_TERN_DEF   = 8'd128;
localparam [3:0]   NVU_SFD_ARM_DEF    = 4'd8;

// ----------------------------------------------------------------------------
// Control states
// ----------------------------------------------------------------------------
localparam integer NVU_SFD_ST_W       = 3;
localparam [2:0]   NVU_SFD_ST_IDLE    = 3'd0;
localparam [2:0]   NVU_SFD_ST_TRACK   = 3'd1;
localparam [2:0]   NVU_SFD_ST_SFD     = 3'd2;
localparam [2:0]   NVU_SFD_ST_COMMIT  = 3'd3;
localparam [2:0]   NVU_SFD_ST_LOCK    = 3'd4;
localparam [2:0]   NVU_SFD_ST_WAIT    = 3'd5;

// ----------------------------------------------------------------------------
// CIR command queue
// ----------------------------------------------------------------------------
localparam integer NVU_SFD_CMD_DEPTH  = 4;
localparam integer NVU_SFD_CMD_AW     = 2;
