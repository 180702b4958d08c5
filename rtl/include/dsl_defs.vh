// ============================================================================
// dsl_defs.vh : widths, flit and message formats, encodings
// ============================================================================
// Included inside a module body. Every unit and the Python model share it.

// ----------------------------------------------------------------------------
// Datapath widths
// ----------------------------------------------------------------------------
localparam integer FLIT_W         = 1024;
localparam integer FLIT_BYTES     = 128;
localparam integer HDR_W          = 32;
localparam integer QUANT_W        = 64;
localparam integer BODY_QUANTA    = 15;
localparam integer BODY_W         = 960;
localparam integer BODY_LSB       = 32;
localparam integer CRC_LSB        = 992;
localparam integer CRC_W          = 32;
localparam integer CRC_DATA_W     = 992;
localparam integer LINE_BYTES     = 256;
localparam integer LINE_W         = 2048;
localparam integer LINE_QUANTA    = 32;
localparam integer MASK_W         = 256;
localparam integer LINE_MASK_W    = 2304;
localparam integer ADDR_W         = 48;
localparam integer PAGE_LSB       = 12;
localparam integer WIN_W          = 36;
localparam integer NODE_W         = 10;
localparam integer SEQ_W          = 10;
localparam integer SEQ_MOD        = 1024;
localparam integer RPLY_DEPTH     = 256;
localparam integer RPLY_IDX_W     = 8;
localparam integer CCNT_W         = 8;
localparam integer QPOS_W         = 4;
localparam integer QLEN_W         = 6;

// ----------------------------------------------------------------------------
// AXI5 ports
// ----------------------------------------------------------------------------
localparam integer AXI_DATA_W     = 1024;
localparam integer AXI_STRB_W     = 128;
localparam integer AXI_SID_W      = 8;
localparam integer AXI_MID_W      = 8;
localparam integer AXI_LEN_W      = 8;
localparam integer AXI_ATOP_W     = 6;

localparam [1:0] AXI_BURST_FIXED  = 2'd0;
localparam [1:0] AXI_BURST_INCR   = 2'd1;
localparam [1:0] AXI_BURST_WRAP   = 2'd2;

localparam [1:0] AXI_RESP_OKAY    = 2'd0;
localparam [1:0] AXI_RESP_EXOKAY  = 2'd1;
localparam [1:0] AXI_RESP_SLVERR  = 2'd2;
localparam [1:0] AXI_RESP_DECERR  = 2'd3;

// AWATOP[5:4] selects the class, [3:0] the operation or endianness
localparam [1:0] ATOP_NONE        = 2'b00;
localparam [1:0] ATOP_STORE       = 2'b01;
localparam [1:0] ATOP_LOAD        = 2'b10;
localparam [5:0] ATOP_SWAP        = 6'b110000;
localparam [5:0] ATOP_COMPARE     = 6'b110001;

// ----------------------------------------------------------------------------
// Tags and slots
// ----------------------------------------------------------------------------
localparam integer TAG_W          = 8;
localparam integer GEN_W          = 4;
localparam integer NUM_RTAGS      = 256;
localparam integer NUM_WTAGS      = 256;
localparam integer OWL_LINES      = 64;
localparam integer OWL_IDX_W      = 6;
localparam integer IB_SLOTS       = 128;
localparam integer IB_SLOT_W      = 7;
localparam integer IB_CTXS        = 128;
localparam integer NUM_OB_WIN     = 32;
localparam integer NUM_IB_WIN     = 32;
localparam integer FW_ROWS        = 1024;
localparam integer FW_ROW_W       = 64;

// ----------------------------------------------------------------------------
// Virtual channels
// ----------------------------------------------------------------------------
localparam integer VC_W           = 2;
localparam [1:0] VC_NONE          = 2'd0;
localparam [1:0] VC_REQ           = 2'd1;
localparam [1:0] VC_RSP           = 2'd2;
localparam [1:0] VC_MGT           = 2'd3;

localparam integer REQ_SLOTS      = 128;
localparam integer RSP_SLOTS      = 256;
localparam integer MGT_SLOTS      = 4;
localparam integer ADV_W          = 9;

// ----------------------------------------------------------------------------
// Flit header, flit bits [31:0]
// ----------------------------------------------------------------------------
localparam integer FH_KIND        = 0;
localparam integer FH_SEQ_LSB     = 1;
localparam integer FH_ACK_LSB     = 11;
localparam integer FH_NAK         = 21;
localparam integer FH_CVC_LSB     = 22;
localparam integer FH_CCNT_LSB    = 24;

localparam KIND_DATA              = 1'b0;
localparam KIND_CTRL              = 1'b1;

// ----------------------------------------------------------------------------
// Message quantum 0, common to every message
// ----------------------------------------------------------------------------
localparam integer MQ_OPC_LSB     = 0;
localparam integer MQ_OPC_W       = 6;
localparam integer MQ_LEN_LSB     = 6;
localparam integer MQ_DST_LSB     = 12;
localparam integer MQ_SRC_LSB     = 22;

// Opcode bits [5:4] are the VC, an all-zero quantum is padding
localparam [5:0] OPC_PAD          = 6'h00;
localparam [5:0] OPC_RD           = 6'h10;
localparam [5:0] OPC_WR           = 6'h11;
localparam [5:0] OPC_WRP          = 6'h12;
localparam [5:0] OPC_ATM          = 6'h13;
localparam [5:0] OPC_RD_RSP       = 6'h20;
localparam [5:0] OPC_WR_RSP       = 6'h21;
localparam [5:0] OPC_ATM_RSP      = 6'h22;
localparam [5:0] OPC_MGT_REQ      = 6'h30;
localparam [5:0] OPC_MGT_RSP      = 6'h31;
localparam [5:0] OPC_MGT_NTF      = 6'h32;
localparam [5:0] OPC_MGT_NTF_ACK  = 6'h33;

// ----------------------------------------------------------------------------
// Request header, two quanta (bits of the 128-bit header)
// ----------------------------------------------------------------------------
localparam integer REQ_HDR_QUANTA = 2;
localparam integer REQ_HDR_W      = 128;
localparam integer RQ_TAG_LSB     = 32;
localparam integer RQ_GEN_LSB     = 40;
localparam integer RQ_NBM1_LSB    = 44;
localparam integer RQ_ATOP_LSB    = 52;
localparam integer RQ_SIZE_LSB    = 58;
localparam integer RQ_PROT_LSB    = 61;
localparam integer RQ_ADDR_LSB    = 64;
localparam integer RQ_CACHE_LSB   = 112;
localparam integer RQ_QOS_LSB     = 116;
localparam integer REQ_MASK_QUANTA = 4;

// ----------------------------------------------------------------------------
// Response header, one quantum
// ----------------------------------------------------------------------------
localparam integer RSP_HDR_W      = 64;
localparam integer RS_TAG_LSB     = 32;
localparam integer RS_GEN_LSB     = 40;
localparam integer RS_STAT_LSB    = 44;
localparam integer RS_OFFS_LSB    = 46;

// ----------------------------------------------------------------------------
// Management message, four header quanta and one value quantum
// ----------------------------------------------------------------------------
localparam integer MGT_MSG_QUANTA = 5;
localparam integer MGT_MSG_W      = 320;
localparam integer MG_PATH        = 32;
localparam integer MG_OP_LSB      = 33;
localparam integer MG_STAT_LSB    = 36;
localparam integer MG_TID_LSB     = 48;
localparam integer MG_MGR_LSB     = 64;
localparam integer MG_MGR_W       = 32;
localparam integer MG_PADDR_LSB   = 96;
localparam integer MG_PADDR_W     = 16;
localparam integer MG_RLEN_LSB    = 128;
localparam integer MG_ROUTE_LSB   = 136;
localparam integer MG_ROUTE_BYTES = 15;
localparam integer MG_VALUE_LSB   = 256;

localparam [2:0] MGT_OP_READ      = 3'd0;
localparam [2:0] MGT_OP_WRITE     = 3'd1;
localparam [2:0] MGT_OP_CWRITE    = 3'd2;
localparam [2:0] MGT_OP_RESET     = 3'd3;

localparam [1:0] MGT_ST_OK        = 2'd0;
localparam [1:0] MGT_ST_FAILED    = 2'd1;
localparam [1:0] MGT_ST_DENIED    = 2'd2;
localparam [1:0] MGT_ST_BADADDR   = 2'd3;

// ----------------------------------------------------------------------------
// CTRL flit body, quantum 0 common, quantum 1 by type
// ----------------------------------------------------------------------------
localparam integer CQ_TYPE_LSB    = 0;
localparam integer CQ_STATE_LSB   = 4;
localparam integer CQ_EPOCH_LSB   = 8;
localparam integer CQ_PEPOCH_LSB  = 16;
localparam integer CQ_MAGIC_LSB   = 48;
localparam integer EPOCH_W        = 8;
localparam [15:0] CTRL_MAGIC      = 16'hD51C;

localparam [3:0] CTRL_IDLE        = 4'd1;
localparam [3:0] CTRL_PARAM       = 4'd2;
localparam [3:0] CTRL_RESUME      = 4'd3;

// PARAM quantum 1
localparam integer CP_VER_LSB     = 64;
localparam integer CP_CAP_LSB     = 72;
localparam integer CP_ADV_REQ_LSB = 80;
localparam integer CP_ADV_RSP_LSB = 89;
localparam integer CP_ADV_MGT_LSB = 98;
localparam [7:0] LINK_VERSION     = 8'd1;

// RESUME quantum 1
localparam integer CR_ACK_LSB     = 64;
localparam integer CR_ROUND       = 74;
localparam integer CR_ECHO        = 75;

// ----------------------------------------------------------------------------
// Link states
// ----------------------------------------------------------------------------
localparam integer LST_W          = 3;
localparam [2:0] LST_DISABLED     = 3'd0;
localparam [2:0] LST_WAIT_PCS     = 3'd1;
localparam [2:0] LST_PARAM        = 3'd2;
localparam [2:0] LST_UP           = 3'd3;
localparam [2:0] LST_RETRAIN      = 3'd4;

// ----------------------------------------------------------------------------
// Link timing
// ----------------------------------------------------------------------------
localparam integer LOSS_LIMIT     = 1024;
localparam integer KEEPALIVE_IDLE = 256;
localparam integer RESET_QUIET    = 2048;
