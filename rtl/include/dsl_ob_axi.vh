// ============================================================================
// dsl_ob_axi.vh : piece record layout of the outbound AXI unit
// ============================================================================
// Included inside a module body after dsl_defs.vh.

// ----------------------------------------------------------------------------
// Piece record, one entry per 256-byte piece
// ----------------------------------------------------------------------------
// Bit 0 is left at zero, because the read and write pieces leave on channels of their own
localparam integer PC_WRITE       = 0;
localparam integer PC_ATOMIC      = 1;
localparam integer PC_ID_LSB      = 2;
localparam integer PC_DST_LSB     = 10;
localparam integer PC_ADDR_LSB    = 20;
localparam integer PC_NBM1_LSB    = 68;
localparam integer PC_FULL        = 76;
localparam integer PC_LINE_LSB    = 77;
localparam integer PC_ERR_LSB     = 83;
localparam integer PC_LAST        = 85;
localparam integer PC_BADDR_LSB   = 86;
localparam integer PC_SIZE_LSB    = 94;
localparam integer PC_BEATS_LSB   = 97;
localparam integer PC_WMASK_LSB   = 105;
localparam integer PC_ATOP_LSB    = 113;
localparam integer PC_PROT_LSB    = 119;
localparam integer PC_CACHE_LSB   = 122;
localparam integer PC_QOS_LSB     = 126;
localparam integer PC_W           = 130;

// ----------------------------------------------------------------------------
// Queue depths
// ----------------------------------------------------------------------------
localparam integer OBA_DESC_DEPTH = 4;
localparam integer OBA_WQ_DEPTH   = 4;
localparam integer OBA_WQ_CNT_W   = 3;
