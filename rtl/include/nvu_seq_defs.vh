// ============================================================================
// nvu_seq_defs.vh : sequencer internal steps and constants
// ============================================================================
// Included inside module bodies after nvu_params.vh, localparams only.

// ----------------------------------------------------------------------------
// Wait-phase steps
// ----------------------------------------------------------------------------
localparam integer NVU_SEQ_STEP_W      = 3;
localparam [2:0]   NVU_SEQ_STEP_SPAN   = 3'd0;
localparam [2:0]   NVU_SEQ_STEP_EDGE   = 3'd1;
localparam [2:0]   NVU_SEQ_STEP_STAMP  = 3'd2;
localparam [2:0]   NVU_SEQ_STEP_CHECK  = 3'd3;
localparam [2:0]   NVU_SEQ_STEP_ARMED  = 3'd4;
localparam [2:0]   NVU_SEQ_STEP_FIRED  = 3'd5;
localparam [2:0]   NVU_SEQ_STEP_LOAD   = 3'd6;
localparam [2:0]   NVU_SEQ_STEP_CIR    = 3'd7;

// ----------------------------------------------------------------------------
// Abort
// ----------------------------------------------------------------------------
localparam integer NVU_SEQ_ABORT_HOLD  = 4;
localparam integer NVU_SEQ_ABORT_CNT_W = 2;
localparam integer NVU_SEQ_ABORT_LAST  = NVU_SEQ_ABORT_HOLD - 1;

// ----------------------------------------------------------------------------
// Schedule arithmetic
// ----------------------------------------------------------------------------
// Cycles from the command pulse to the first preamble or hunting cycle
localparam integer NVU_SEQ_TX_IMM_LEAD = NVU_TX_IMM_CYC - 1;
localparam integer NVU_SEQ_RX_IMM_LEAD = NVU_RX_IMM_CYC - 1;

// Shortest and longest accepted lead, counted from the command pulse
localparam integer NVU_SEQ_TX_MIN_LEAD = NVU_TX_SETUP_CYC - 1;
localparam integer NVU_SEQ_RX_MIN_LEAD = NVU_RX_SETUP_CYC - 1;
localparam integer NVU_SEQ_MAX_LEAD    = (1 << (NVU_CYC_W - 1)) - 2;

// Compare lead ahead of the start pulse
localparam integer NVU_SEQ_TX_FIRE     = NVU_TX_LAT + 1;
localparam integer NVU_SEQ_RX_FIRE     = 2;

// SHR span in samples, (PSR + S) N
localparam integer NVU_SEQ_SYMS_W      = 13;
localparam integer NVU_SEQ_SPAN_W      = 22;

// STS span in cycles, G segments and the final gap
localparam integer NVU_SEQ_STS_SEG     = (NVU_STS_GAP + NVU_STS_ACTIVE) / NVU_LANES;
localparam integer NVU_SEQ_STS_TAIL    = NVU_STS_GAP / NVU_LANES;
localparam integer NVU_SEQ_STS_SPAN1   = 1 * NVU_SEQ_STS_SEG + NVU_SEQ_STS_TAIL;
localparam integer NVU_SEQ_STS_SPAN2   = 2 * NVU_SEQ_STS_SEG + NVU_SEQ_STS_TAIL;
localparam integer NVU_SEQ_STS_SPAN4   = 4 * NVU_SEQ_STS_SEG + NVU_SEQ_STS_TAIL;

// Restart after an abandon, held until every unit has taken the abort
localparam integer NVU_SEQ_HOLD_W      = 3;
localparam integer NVU_SEQ_HOLD_LAST   = NVU_ABORT_BOUND - 1;

// Timestamp offsets at 1/1024 sample, signed, antenna delay included
localparam integer NVU_SEQ_XOFS_W      = 22;
localparam integer NVU_SEQ_DIFF_W      = NVU_SEQ_XOFS_W + 1;
localparam integer NVU_SEQ_ROUND_W     = NVU_SEQ_XOFS_W - NVU_TS_XFRAC;
