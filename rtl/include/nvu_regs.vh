// ============================================================================
// nvu_regs.vh : APB register map, offsets and fields
// ============================================================================
// Byte offsets within the block. Every register is one 32-bit word.

// ----------------------------------------------------------------------------
// Control and status
// ----------------------------------------------------------------------------
localparam [15:0]  NVU_REG_ID           = 16'h0000;
localparam [15:0]  NVU_REG_VERSION      = 16'h0004;
localparam [15:0]  NVU_REG_CTRL         = 16'h0008;
localparam [15:0]  NVU_REG_HOLD         = 16'h000C;
localparam [15:0]  NVU_REG_STATUS       = 16'h0010;
localparam [15:0]  NVU_REG_IRQ_PEND     = 16'h0014;
localparam [15:0]  NVU_REG_IRQ_EN       = 16'h0018;
localparam [15:0]  NVU_REG_ERR          = 16'h001C;
localparam [15:0]  NVU_REG_SYS_TIME_LO  = 16'h0020;
localparam [15:0]  NVU_REG_SYS_TIME_HI  = 16'h0024;

localparam [31:0]  NVU_ID_VALUE         = 32'h4E56_5531;
localparam [31:0]  NVU_VERSION_VALUE    = 32'h0001_0000;

// CTRL command bits, write one to act, read as zero
localparam integer NVU_CTRL_TX_START    = 0;
localparam integer NVU_CTRL_RX_START    = 1;
localparam integer NVU_CTRL_DELAYED     = 2;
localparam integer NVU_CTRL_ABORT       = 3;
localparam integer NVU_CTRL_COMMIT      = 4;

// STATUS fields
localparam integer NVU_STATUS_PHASE_LSB = 0;
localparam integer NVU_STATUS_BUSY      = 4;
localparam integer NVU_STATUS_CIR_VALID = 5;
localparam integer NVU_STATUS_DIRTY     = 6;
localparam integer NVU_STATUS_HELD      = 7;

// ERR sticky flags, write one to clear
localparam integer NVU_ERR_W            = 7;
localparam integer NVU_ERR_BUSY_KEY     = 0;
localparam integer NVU_ERR_BUSY_TABLE   = 1;
localparam integer NVU_ERR_BUSY_TXBUF   = 2;
localparam integer NVU_ERR_CMD_BUSY     = 3;
localparam integer NVU_ERR_SLIP_DEFER   = 4;
localparam integer NVU_ERR_CMD_ILLEGAL  = 5;
localparam integer NVU_ERR_STS_UNDERRUN = 6;

// ----------------------------------------------------------------------------
// Shadowed configuration
// ----------------------------------------------------------------------------
localparam [15:0]  NVU_REG_MODE         = 16'h0040;
localparam [15:0]  NVU_REG_PSR          = 16'h0044;
localparam [15:0]  NVU_REG_DX_TIME_LO   = 16'h0048;
localparam [15:0]  NVU_REG_DX_TIME_HI   = 16'h004C;
localparam [15:0]  NVU_REG_ANT_DLY      = 16'h0050;
localparam [15:0]  NVU_REG_PTO          = 16'h0054;
localparam [15:0]  NVU_REG_SFDTO        = 16'h0058;
localparam [15:0]  NVU_REG_FTO          = 16'h005C;
localparam [15:0]  NVU_REG_NCO_INIT     = 16'h0060;
localparam [15:0]  NVU_REG_AGC_CFG      = 16'h0064;
localparam [15:0]  NVU_REG_DC_CFG       = 16'h0068;
localparam [15:0]  NVU_REG_ACQ_CFG      = 16'h006C;
localparam [15:0]  NVU_REG_CIR_CFG      = 16'h0070;
localparam [15:0]  NVU_REG_FP_CFG       = 16'h0074;
localparam [15:0]  NVU_REG_STS_CFG      = 16'h0078;
localparam [15:0]  NVU_REG_STS_FRAME    = 16'h007C;
localparam [15:0]  NVU_REG_TX_LEN       = 16'h0080;
localparam [15:0]  NVU_REG_CFO_CFG      = 16'h0084;
localparam [15:0]  NVU_REG_SFD_CFG      = 16'h0088;
localparam [15:0]  NVU_REG_DET_CFG      = 16'h008C;

// MODE fields
localparam integer NVU_MODE_PRF         = 0;
localparam integer NVU_MODE_CODE_LEN    = 1;
localparam integer NVU_MODE_SFD_LEN     = 2;
localparam integer NVU_MODE_STS_LSB     = 3;
localparam integer NVU_MODE_RATE        = 5;
localparam integer NVU_MODE_PAYLOAD     = 6;
localparam integer NVU_MODE_REARM       = 7;
localparam integer NVU_MODE_CHAIN       = 8;
localparam integer NVU_MODE_W           = 9;

// ANT_DLY fields
localparam integer NVU_ANT_TX_LSB       = 0;
localparam integer NVU_ANT_RX_LSB       = 16;

// AGC_CFG fields
localparam integer NVU_AGC_EN           = 0;
localparam integer NVU_AGC_INIT_LSB     = 8;
localparam integer NVU_AGC_HIGH_LSB     = 16;
localparam integer NVU_AGC_LOW_LSB      = 24;
localparam integer NVU_AGC_LEVEL_W      = 7;

// DC_CFG fields
localparam integer NVU_DC_SHIFT_LSB     = 0;
localparam integer NVU_DC_SHIFT_W       = 4;

// ACQ_CFG fields
localparam integer NVU_ACQ_M_LSB        = 0;
localparam integer NVU_ACQ_CFAR_LSB     = 8;
localparam integer NVU_ACQ_CFAR_W       = 8;

// CIR_CFG fields
localparam integer NVU_CIR_PEAK_LSB     = 0;
localparam integer NVU_CIR_SHIFT_LSB    = 12;
localparam integer NVU_CIR_SHIFT_W      = 4;

// FP_CFG fields
localparam integer NVU_FP_NOISE_LSB     = 0;
localparam integer NVU_FP_PEAK_LSB      = 8;
localparam integer NVU_FP_FIELD_W       = 8;

// STS_CFG fields
localparam integer NVU_STS_OFFSET_LSB   = 0;
localparam integer NVU_STS_OFFSET_W     = 8;
localparam integer NVU_STS_MARGIN_LSB   = 8;
localparam integer NVU_STS_MARGIN_W     = 8;
localparam integer NVU_STS_PNR_LSB      = 16;
localparam integer NVU_STS_PNR_W        = 8;

// CFO_CFG fields, a zero SCALE, KP or KI selects the default
localparam integer NVU_CFO_KP_LSB       = 16;
localparam integer NVU_CFO_KI_LSB       = 20;
localparam integer NVU_CFO_HOLD_BIT     = 24;

// SFD_CFG fields, a zero END, TERN or ARM selects the default, a zero SOFT
// the mismatch count
localparam integer NVU_SFD_END_LSB      = 0;
localparam integer NVU_SFD_END_W        = 8;
localparam integer NVU_SFD_TERN_LSB     = 8;
localparam integer NVU_SFD_TERN_W       = 8;
localparam integer NVU_SFD_ERRS_LSB     = 16;
localparam integer NVU_SFD_ERRS_W       = 4;
localparam integer NVU_SFD_ARM_LSB      = 20;
localparam integer NVU_SFD_ARM_W        = 4;
localparam integer NVU_SFD_SOFT_LSB     = 24;
localparam integer NVU_SFD_SOFT_W       = 8;

// DET_CFG fields, a zero FACTOR or SYMS selects the default
localparam integer NVU_DET_FACTOR_LSB   = 0;
localparam integer NVU_DET_FACTOR_W     = 8;
localparam integer NVU_DET_SYMS_LSB     = 8;
localparam integer NVU_DET_SYMS_W       = 8;

// TX_LEN fields
localparam integer NVU_TX_LEN_W         = 10;

// ----------------------------------------------------------------------------
// Idle-only tables, not shadowed
// ----------------------------------------------------------------------------
localparam [15:0]  NVU_REG_STS_KEY0     = 16'h00C0;
localparam [15:0]  NVU_REG_STS_IV0      = 16'h00D0;
localparam [15:0]  NVU_REG_CODE0        = 16'h00E0;
localparam [15:0]  NVU_REG_SFD_TABLE    = 16'h0100;
localparam integer NVU_CODE_WORDS       = 8;

// ----------------------------------------------------------------------------
// Results, one numbered set
// ----------------------------------------------------------------------------
localparam [15:0]  NVU_REG_RES_FRAME    = 16'h0140;
localparam [15:0]  NVU_REG_TX_TS_LO     = 16'h0144;
localparam [15:0]  NVU_REG_TX_TS_HI     = 16'h0148;
localparam [15:0]  NVU_REG_RX_TS_LO     = 16'h014C;
localparam [15:0]  NVU_REG_RX_TS_HI     = 16'h0150;
localparam [15:0]  NVU_REG_RMARKER_LO   = 16'h0154;
localparam [15:0]  NVU_REG_RMARKER_HI   = 16'h0158;
localparam [15:0]  NVU_REG_STS_TS_LO    = 16'h015C;
localparam [15:0]  NVU_REG_STS_TS_HI    = 16'h0160;
localparam [15:0]  NVU_REG_FP_INDEX     = 16'h0164;
localparam [15:0]  NVU_REG_STS_FP_INDEX = 16'h0168;
localparam [15:0]  NVU_REG_FP_AMP       = 16'h016C;
localparam [15:0]  NVU_REG_PEAK_AMP     = 16'h0170;
localparam [15:0]  NVU_REG_NOISE        = 16'h0174;
localparam [15:0]  NVU_REG_ACC_COUNT    = 16'h0178;
localparam [15:0]  NVU_REG_PDOA         = 16'h017C;
localparam [15:0]  NVU_REG_CFO_PPM      = 16'h0180;
localparam [15:0]  NVU_REG_CFO_NCO      = 16'h0184;
localparam [15:0]  NVU_REG_SLIPS        = 16'h0188;
localparam [15:0]  NVU_REG_AGC_STAT     = 16'h018C;
localparam [15:0]  NVU_REG_CLIP_CNT     = 16'h0190;
localparam [15:0]  NVU_REG_CIR_STAT     = 16'h0194;
localparam [15:0]  NVU_REG_FRAME_CNT    = 16'h0198;
localparam [15:0]  NVU_REG_DROP_CNT     = 16'h019C;
localparam [15:0]  NVU_REG_RX_INFO      = 16'h01A0;
localparam [15:0]  NVU_REG_ACQ_NOISE    = 16'h01A4;
localparam [15:0]  NVU_REG_RS_CORR      = 16'h01A8;
localparam [15:0]  NVU_REG_DET_STAT     = 16'h01AC;

// RES_FRAME fields
localparam integer NVU_RES_NUM_LSB      = 0;
localparam integer NVU_RES_NUM_W        = 16;
localparam integer NVU_RES_IS_TX        = 16;
localparam integer NVU_RES_TS_VALID     = 17;
localparam integer NVU_RES_FP_VALID     = 18;
localparam integer NVU_RES_STATS_VALID  = 19;
localparam integer NVU_RES_STS_VALID    = 20;
localparam integer NVU_RES_ATTACK       = 21;
localparam integer NVU_RES_FAILED       = 22;

// Statistics fields
localparam integer NVU_ACC_SKIP_LSB     = 16;
localparam integer NVU_AGC_GAIN1_LSB    = 8;
localparam integer NVU_AGC_STEPS0_LSB   = 16;
localparam integer NVU_AGC_STEPS1_LSB   = 24;
localparam integer NVU_CLIP_CHAIN1_LSB  = 16;
localparam integer NVU_CIR_STAT_STS     = 2;
localparam integer NVU_RX_INFO_RATE     = 16;
localparam integer NVU_RX_INFO_PHR      = 17;
localparam integer NVU_RX_INFO_PHR_ERR  = 18;
localparam integer NVU_RX_INFO_PAY_ERR  = 19;
localparam integer NVU_DET_RECENTRE_LSB = 0;
localparam integer NVU_DET_ABANDON_LSB  = 8;
localparam integer NVU_DET_COUNT_W      = 8;

// ----------------------------------------------------------------------------
// Buffers and CIR windows
// ----------------------------------------------------------------------------
localparam [15:0]  NVU_WIN_TX_BUF       = 16'h1000;
localparam [15:0]  NVU_WIN_RX_BUF       = 16'h1400;
localparam [15:0]  NVU_WIN_CIR0         = 16'h2000;
localparam [15:0]  NVU_WIN_CIR1         = 16'h3000;
localparam integer NVU_WIN_BUF_BYTES    = 1024;
localparam integer NVU_WIN_CIR_BYTES    = 4096;
localparam integer NVU_CIR_WAIT_MAX     = 4;
