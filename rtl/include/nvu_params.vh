// ============================================================================
// nvu_params.vh : block-wide widths, fields and encodings
// ============================================================================
// Included inside module bodies, so it holds localparams only and no guard.

// ----------------------------------------------------------------------------
// Structure
// ----------------------------------------------------------------------------
localparam integer NVU_LANES        = 8;
localparam integer NVU_LANE_W       = 3;
localparam integer NVU_CHAINS       = 2;

// ----------------------------------------------------------------------------
// Sample ports
// ----------------------------------------------------------------------------
localparam integer NVU_ADC_W        = 8;
localparam integer NVU_GAIN_W       = 5;
localparam integer NVU_GAIN_STEP_DB = 3;
localparam integer NVU_SMP_W        = 10;
localparam integer NVU_PULSE_W      = 2;

// Ternary code, table and pulse encoding
localparam [1:0]   NVU_TERN_ZERO    = 2'b00;
localparam [1:0]   NVU_TERN_POS     = 2'b01;
localparam [1:0]   NVU_TERN_NEG     = 2'b11;

// ----------------------------------------------------------------------------
// Time
// ----------------------------------------------------------------------------
localparam integer NVU_TIME_W       = 40;
localparam integer NVU_SUB_W        = 7;
localparam integer NVU_CYC_LSB      = 10;
localparam integer NVU_CYC_W        = NVU_TIME_W - NVU_CYC_LSB;
localparam integer NVU_SMPT_W       = NVU_TIME_W - NVU_SUB_W;
localparam integer NVU_ANT_DLY_W    = 16;
localparam integer NVU_TIMEOUT_W    = 32;

// ----------------------------------------------------------------------------
// Modes
// ----------------------------------------------------------------------------
localparam integer NVU_CODE_MAX     = 127;
localparam integer NVU_CODE_W       = 2 * 128;
localparam integer NVU_SFD_MAX      = 16;
localparam integer NVU_SFD_TBL_W    = 2 * NVU_SFD_MAX;
localparam integer NVU_PSR_W        = 13;
localparam integer NVU_PSR_MIN      = 32;
localparam integer NVU_PSR_MAX      = 4096;
localparam integer NVU_SYM_W        = 9;
localparam integer NVU_STSSEG_W     = 2;
localparam integer NVU_M_W          = 5;
localparam integer NVU_M_MIN        = 4;
localparam integer NVU_M_MAX        = 16;

// STS segment field
localparam [1:0]   NVU_STS_NONE     = 2'd0;
localparam [1:0]   NVU_STS_ONE      = 2'd1;
localparam [1:0]   NVU_STS_TWO      = 2'd2;
localparam [1:0]   NVU_STS_FOUR     = 2'd3;

// STS geometry in samples
localparam integer NVU_STS_GAP      = 512;
localparam integer NVU_STS_ACTIVE   = 32768;

// ----------------------------------------------------------------------------
// Receive datapath
// ----------------------------------------------------------------------------
localparam integer NVU_NCO_W        = 24;
localparam integer NVU_CORR_W       = 12;
localparam integer NVU_CIR_TAPS     = 512;
localparam integer NVU_TAP_W        = 9;
localparam integer NVU_CIR_W        = 24;
localparam integer NVU_ACC_BANKS    = 8;
localparam integer NVU_ACC_DEPTH    = 128;
localparam integer NVU_ACC_AW       = 7;
localparam integer NVU_RES_DEPTH    = 1024;
localparam integer NVU_RES_AW       = 10;
localparam integer NVU_ACCCNT_W     = 13;
localparam integer NVU_STS_TAPS     = 64;
localparam integer NVU_FRAC_W       = 7;
// First-path indices and drift terms carry three bits below the time unit, so the timestamp
// sum is rounded once
localparam integer NVU_TS_XFRAC     = 3;
localparam integer NVU_TS_IDX_W     = 16 + NVU_TS_XFRAC;
localparam integer NVU_TS_DRIFT_W   = 16 + NVU_TS_XFRAC;
localparam integer NVU_SLIP_MIN_CYC = 256;
localparam integer NVU_COUNT_W      = 16;

// Slip direction
localparam         NVU_SLIP_REPEAT  = 1'b0;
localparam         NVU_SLIP_SKIP    = 1'b1;

// ----------------------------------------------------------------------------
// Sequencer phase, broadcast to every unit
// ----------------------------------------------------------------------------
localparam integer NVU_PHASE_W      = 4;
localparam [3:0]   NVU_PH_IDLE      = 4'd0;
localparam [3:0]   NVU_PH_TX_WAIT   = 4'd1;
localparam [3:0]   NVU_PH_TX_SHR    = 4'd2;
localparam [3:0]   NVU_PH_TX_STS    = 4'd3;
localparam [3:0]   NVU_PH_TX_DATA   = 4'd4;
localparam [3:0]   NVU_PH_TX_END    = 4'd5;
localparam [3:0]   NVU_PH_RX_WAIT   = 4'd6;
localparam [3:0]   NVU_PH_RX_HUNT   = 4'd7;
localparam [3:0]   NVU_PH_RX_TRACK  = 4'd8;
localparam [3:0]   NVU_PH_RX_SFD    = 4'd9;
localparam [3:0]   NVU_PH_RX_STS    = 4'd10;
localparam [3:0]   NVU_PH_RX_PHR    = 4'd11;
localparam [3:0]   NVU_PH_RX_DATA   = 4'd12;
localparam [3:0]   NVU_PH_RX_END    = 4'd13;
localparam [3:0]   NVU_PH_ABORT     = 4'd14;
localparam [3:0]   NVU_PH_REARM     = 4'd15;

// Sequencer timing, cycles
localparam integer NVU_ABORT_BOUND  = 8;
localparam integer NVU_TX_LAT       = 2;
localparam integer NVU_TX_IMM_CYC   = 16;
localparam integer NVU_TX_SETUP_CYC = 16;
localparam integer NVU_RX_IMM_CYC   = 4;
localparam integer NVU_RX_SETUP_CYC = 4;

// ----------------------------------------------------------------------------
// Events, one bit each, same positions as IRQ_PEND
// ----------------------------------------------------------------------------
localparam integer NVU_EVT_W        = 18;
localparam integer NVU_EVT_TX_DONE  = 0;
localparam integer NVU_EVT_RX_DONE  = 1;
localparam integer NVU_EVT_DETECT   = 2;
localparam integer NVU_EVT_SFD      = 3;
localparam integer NVU_EVT_PTO      = 4;
localparam integer NVU_EVT_SFDTO    = 5;
localparam integer NVU_EVT_FTO      = 6;
localparam integer NVU_EVT_SFD_FAIL = 7;
localparam integer NVU_EVT_LATE     = 8;
localparam integer NVU_EVT_PHR_ERR  = 9;
localparam integer NVU_EVT_PAY_ERR  = 10;
localparam integer NVU_EVT_ATTACK   = 11;
localparam integer NVU_EVT_BUSY_WR  = 12;
localparam integer NVU_EVT_ABORTED  = 13;
localparam integer NVU_EVT_TS_READY = 14;
localparam integer NVU_EVT_DROPPED  = 15;
localparam integer NVU_EVT_CIR_PUB  = 16;
localparam integer NVU_EVT_REARM    = 17;

// ----------------------------------------------------------------------------
// APB
// ----------------------------------------------------------------------------
localparam integer NVU_APB_AW       = 16;
localparam integer NVU_APB_DW       = 32;
localparam integer NVU_BUF_AW       = 8;
