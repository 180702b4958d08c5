// ============================================================================
// dsl_tx_pack.vh : transmit packer slot states and stream sizes
// ============================================================================
// Included inside a module body, after dsl_defs.vh.

// ----------------------------------------------------------------------------
// Staging slots
// ----------------------------------------------------------------------------
localparam integer PK_SLOTS = 2;
localparam integer PK_REQ_FIFO = 6;
localparam integer PK_SLOT_ST_W = 2;

localparam [1:0] SLOT_FREE = 2'd0;
localparam [1:0] SLOT_WAIT = 2'd1;
localparam [1:0] SLOT_READY = 2'd2;
localparam [1:0] SLOT_CLAIMED = 2'd3;

// ----------------------------------------------------------------------------
// Message streams, in quanta
// ----------------------------------------------------------------------------
localparam integer REQ_DATA_Q = LINE_QUANTA + REQ_MASK_QUANTA;
localparam integer REQ_STREAM_Q = REQ_HDR_QUANTA + REQ_DATA_Q;
localparam integer RSP_STREAM_Q = 1 + LINE_QUANTA;
localparam integer MGT_STREAM_Q = MGT_MSG_QUANTA;
localparam integer REQ_STREAM_W = REQ_STREAM_Q * QUANT_W;
localparam integer RSP_STREAM_W = RSP_STREAM_Q * QUANT_W;
localparam integer MGT_STREAM_W = MGT_STREAM_Q * QUANT_W;

// Streams after the rotators. A request header never starts past quantum 13.
localparam integer PK_SHIFT_Q = BODY_QUANTA - 1;
localparam integer REQ_PLACED_W = REQ_STREAM_W + (PK_SHIFT_Q - 1) * QUANT_W;
localparam integer RSP_PLACED_W = RSP_STREAM_W + PK_SHIFT_Q * QUANT_W;
localparam integer MGT_PLACED_W = MGT_STREAM_W + PK_SHIFT_Q * QUANT_W;

// A request starts at quantum 13 at the latest, so at most 36 quanta remain
localparam integer CONT_Q = REQ_STREAM_Q - REQ_HDR_QUANTA;
localparam integer CONT_W = CONT_Q * QUANT_W;

// ----------------------------------------------------------------------------
// Packing limits
// ----------------------------------------------------------------------------
localparam integer PK_VCS = 3;
localparam integer PK_REQ = 0;
localparam integer PK_RSP = 1;
localparam integer PK_MGT = 2;
localparam integer POS_W = 4;
localparam integer REM_W = 6;

// Last body position where each header still fits
localparam [3:0] FIT_LAST_REQ = 4'd13;
localparam [3:0] FIT_LAST_RSP = 4'd14;
localparam [3:0] FIT_LAST_MGT = 4'd11;
