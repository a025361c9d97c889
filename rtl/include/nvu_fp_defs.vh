// ============================================================================
// nvu_fp_defs.vh : first-path unit widths and constants
// ============================================================================
// Included inside module bodies after nvu_params.vh, localparams only.

// ----------------------------------------------------------------------------
// Magnitude
// ----------------------------------------------------------------------------
localparam integer NVU_FP_MAG_W         = 24;
localparam integer NVU_FP_MAG_LAT       = 3;
localparam integer NVU_FP_CMAG_W        = NVU_FP_MAG_W + 1;

// ----------------------------------------------------------------------------
// Window and noise taps
// ----------------------------------------------------------------------------
localparam integer NVU_FP_WIN_TAPS      = 32;
localparam integer NVU_FP_SLOT_W        = 5;
localparam integer NVU_FP_WIN_MAG_W     = NVU_FP_WIN_TAPS * NVU_FP_MAG_W;
localparam integer NVU_FP_POS_W         = 11;
localparam [10:0]  NVU_FP_WIN_PRE       = 11'd24;
localparam integer NVU_FP_NLOG_W        = 3;
localparam integer NVU_FP_NLOG_MAX      = 7;
localparam integer NVU_FP_NSUM_W        = NVU_FP_MAG_W + NVU_FP_NLOG_MAX;

// ----------------------------------------------------------------------------
// Thresholds
// ----------------------------------------------------------------------------
localparam integer NVU_FP_CFG_W         = 8;
localparam integer NVU_FP_NOISE_FRAC    = 4;
localparam integer NVU_FP_PEAK_FRAC     = 8;
localparam integer NVU_FP_PROD_W        = NVU_FP_CMAG_W + NVU_FP_CFG_W;
localparam integer NVU_FP_THR_W         = NVU_FP_PROD_W - NVU_FP_NOISE_FRAC;
localparam integer NVU_FP_TREE_LAT      = 3;

// ----------------------------------------------------------------------------
// Lobe refinement
// ----------------------------------------------------------------------------
localparam integer NVU_FP_ROT_CYC       = 33;
localparam integer NVU_FP_ROT_W         = 6;
localparam integer NVU_FP_LOBE_REACH    = 3;
localparam integer NVU_FP_V_W           = 16;
localparam integer NVU_FP_SHIFT_W       = 4;
localparam integer NVU_FP_PROD_HALF_W   = NVU_FP_V_W + 8;
localparam integer NVU_FP_PROJ_W        = 2 * NVU_FP_V_W + 1;
localparam integer NVU_FP_RATIO_W       = NVU_FP_PROJ_W + 3;
localparam integer NVU_FP_Q_BITS        = 10;
localparam integer NVU_FP_Q_W           = NVU_FP_Q_BITS + 1;
localparam integer NVU_FP_SPAN_W        = 8;
localparam integer NVU_FP_SPAN_BIN_W    = 4;
localparam integer NVU_FP_SPAN_REST_W   = NVU_FP_SPAN_W - NVU_FP_SPAN_BIN_W;
localparam integer NVU_FP_POINT_W       = 6;
localparam integer NVU_FP_POINT_REST_W  = NVU_FP_Q_W - NVU_FP_POINT_W;
localparam integer NVU_FP_TPL_W         = 10;
localparam integer NVU_FP_TPL_AW        = NVU_FP_SPAN_BIN_W + 1 + NVU_FP_POINT_W;
localparam integer NVU_FP_TPL_PAIR_W    = 2 * NVU_FP_TPL_W;
localparam integer NVU_FP_MIX_W         = NVU_FP_TPL_W + NVU_FP_POINT_REST_W;
localparam integer NVU_FP_BLEND_W       = NVU_FP_MIX_W + NVU_FP_SPAN_REST_W;
localparam integer NVU_FP_BLEND_SHIFT   = NVU_FP_POINT_REST_W + NVU_FP_SPAN_REST_W;
localparam integer NVU_FP_WEIGHT_W      = 8;
localparam integer NVU_FP_Z_W           = NVU_FP_V_W + NVU_FP_WEIGHT_W + 1;
localparam integer NVU_FP_LOBE_PARTS    = 6 * NVU_CHAINS;
localparam integer NVU_FP_TAPS_W        = NVU_FP_LOBE_PARTS * NVU_FP_V_W;
localparam integer NVU_FP_Z_SHIFT       = 5;

// ----------------------------------------------------------------------------
// CORDIC
// ----------------------------------------------------------------------------
// Step angles are round(2^16 atan(2^-i) / (2 pi))
localparam integer NVU_FP_CORDIC_W      = 21;
localparam integer NVU_FP_CORDIC_STEPS  = 14;
localparam integer NVU_FP_ANGLE_W       = 16;
localparam [NVU_FP_CORDIC_STEPS*NVU_FP_ANGLE_W-1:0] NVU_FP_ATAN = {
  16'd1,    16'd3,    16'd5,    16'd10,   16'd20,   16'd41,   16'd81,
  16'd163,  16'd326,  16'd651,  16'd1297, 16'd2555, 16'd4836, 16'd8192
};

// ----------------------------------------------------------------------------
// Referral to antenna 0
// ----------------------------------------------------------------------------
// (SCALE x CARRIER_MUL + 2^29) >> 30 equals floor((4096 SCALE + 7812) / 15625)
// for every 16-bit SCALE, so G / 2^32 stands for 1 / (C x 2^16)
localparam integer NVU_FP_CARRIER_MUL_W = 29;
localparam [28:0]  NVU_FP_CARRIER_MUL   = 29'd281474977;
localparam integer NVU_FP_CARRIER_SHIFT = 30;
localparam integer NVU_FP_CARRIER_W     = 15;
localparam integer NVU_FP_REF_PROD_W    = NVU_FP_Q_W + NVU_FP_ANGLE_W + 1;
localparam integer NVU_FP_REF_SHIFT     = 32;
localparam integer NVU_FP_REF_W         = 9;
localparam integer NVU_FP_FINE_W        = 12;
localparam integer NVU_FP_FINE_BITS     = 10;

// ----------------------------------------------------------------------------
// STS search
// ----------------------------------------------------------------------------
localparam integer NVU_FP_STS_TAPS      = 64;
localparam integer NVU_FP_STS_AW        = 6;
localparam [10:0]  NVU_FP_STS_WIN       = 11'd8;
localparam [2:0]   NVU_FP_STS_NLOG      = 3'd3;
localparam integer NVU_FP_STS_CLASSES   = 8;
localparam integer NVU_FP_STS_CLASS_W   = 3;
localparam integer NVU_FP_SIDE_W        = NVU_FP_CMAG_W + NVU_FP_STS_CLASS_W;
localparam integer NVU_FP_TRUST_W       = NVU_FP_SIDE_W + NVU_FP_CFG_W + 1;
localparam [2:0]   NVU_FP_SIDE_KEPT     = 3'd5;
localparam [2:0]   NVU_FP_STS_FLOOR     = 3'd5;
localparam [5:0]   NVU_FP_PEAK_SCALE    = 6'd40;

// ----------------------------------------------------------------------------
// Results
// ----------------------------------------------------------------------------
localparam integer NVU_FP_INDEX_W       = NVU_TS_IDX_W;
localparam integer NVU_FP_LATENCY       = 93;
localparam integer NVU_FP_STS_LATENCY   = 155;
