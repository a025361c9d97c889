// ============================================================================
// nvu_sts_defs.vh : STS unit widths, geometry and states
// ============================================================================
// Included inside module bodies after nvu_params.vh.

// ----------------------------------------------------------------------------
// AES core and keystream FIFO
// ----------------------------------------------------------------------------
localparam integer NVU_STS_BLOCK_W     = 128;
localparam integer NVU_STS_ROUNDS      = 10;
localparam integer NVU_STS_ROUND_W     = 4;
localparam integer NVU_STS_KS_CNT_W    = 8;
localparam integer NVU_STS_TAKE_W      = 2;
localparam integer NVU_STS_FIFO_BITS   = 384;

// ----------------------------------------------------------------------------
// Segment geometry, samples
// ----------------------------------------------------------------------------
// Positions are counted from 512 + OFFSET after the RMARKER, within the segment.
localparam integer NVU_STS_POS_W       = 18;
localparam integer NVU_STS_SEG_LEN     = NVU_STS_GAP + NVU_STS_ACTIVE;
localparam integer NVU_STS_SEG_SWITCH  = NVU_STS_SEG_LEN - 256;
localparam integer NVU_STS_PART_LEN_W  = 10;
localparam integer NVU_STS_PART_LAST   = NVU_STS_ACTIVE / (1 << NVU_STS_PART_LEN_W);
localparam integer NVU_STS_SEG_CNT_W   = 3;

// Pulses, counted within a segment
localparam integer NVU_STS_PULSE_W     = 14;
localparam integer NVU_STS_PULSES_P8   = NVU_STS_ACTIVE / 8;
localparam integer NVU_STS_PULSES_P4   = NVU_STS_ACTIVE / 4;

// ----------------------------------------------------------------------------
// STS CIR
// ----------------------------------------------------------------------------
localparam integer NVU_STS_TAP_W       = 6;
localparam integer NVU_STS_SLOTS       = NVU_LANES + 1;
localparam integer NVU_STS_SLOT_W      = NVU_SMP_W + 2;
localparam integer NVU_STS_TERM_W      = NVU_SMP_W + 3;
localparam integer NVU_STS_ACC_W       = NVU_CIR_W;
localparam integer NVU_STS_WIN         = 18;
localparam integer NVU_STS_WIN_W       = 5;

// RMARKER sample is taken this many cycles after sfd_confirm
localparam integer NVU_STS_RM_WAIT     = 3;

// ----------------------------------------------------------------------------
// Receive states
// ----------------------------------------------------------------------------
localparam integer NVU_STS_ST_W        = 3;
localparam [2:0]   NVU_STS_ST_IDLE     = 3'd0;
localparam [2:0]   NVU_STS_ST_WAIT     = 3'd1;
localparam [2:0]   NVU_STS_ST_TRACK    = 3'd2;
localparam [2:0]   NVU_STS_ST_DRAIN    = 3'd3;
localparam [2:0]   NVU_STS_ST_STREAM   = 3'd4;
