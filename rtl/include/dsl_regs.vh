// ============================================================================
// dsl_regs.vh : register addresses, fields and reset values
// ============================================================================
// Included inside a module body after dsl_defs.vh. Byte addresses of the
// APB and management register space, 32-bit registers, word aligned.

localparam integer REG_ADDR_W              = 16;
localparam integer REG_DATA_W              = 32;

// ----------------------------------------------------------------------------
// Device and link, 0x0000
// ----------------------------------------------------------------------------
localparam [15:0] REG_DEV_VENDOR           = 16'h0000;
localparam [15:0] REG_DEV_VERSION          = 16'h0004;
localparam [15:0] REG_DEV_ID               = 16'h0008;
localparam [15:0] REG_PORT_OWNER           = 16'h000C;
localparam [15:0] REG_EVT_STATUS           = 16'h0010;
localparam [15:0] REG_LINK_CTRL            = 16'h0014;
localparam [15:0] REG_LINK_STATUS          = 16'h0018;

// ----------------------------------------------------------------------------
// Notification table, 0x0100, entry n at + n * REG_NTF_STRIDE
// ----------------------------------------------------------------------------
localparam [15:0] REG_NTF_REG              = 16'h0100;
localparam [15:0] REG_NTF_ROUTE0           = 16'h0104;
localparam [15:0] REG_NTF_ROUTE1           = 16'h0108;
localparam [15:0] REG_NTF_ROUTE2           = 16'h010C;
localparam [15:0] REG_NTF_ROUTE3           = 16'h0110;
localparam [15:0] REG_NTF_TIMING           = 16'h0114;
localparam [15:0] REG_NTF_STRIDE           = 16'h0020;
localparam integer NTF_ENTRIES             = 4;
localparam integer NTF_ROUTE_WORDS         = 4;

// ----------------------------------------------------------------------------
// Link and tag timing, 0x0200
// ----------------------------------------------------------------------------
localparam [15:0] REG_TMO_TICK             = 16'h0200;
localparam [15:0] REG_ABORT_BOUND          = 16'h0204;
localparam [15:0] REG_QUARANTINE           = 16'h0208;
localparam [15:0] REG_REPLAY_TMO           = 16'h020C;
localparam [15:0] REG_RETRAIN_LIMIT        = 16'h0210;
localparam [15:0] REG_RETRAIN_TMO          = 16'h0214;
localparam [15:0] REG_ACK_COAL             = 16'h0218;
localparam [15:0] REG_PARAM_INTERVAL       = 16'h021C;

// ----------------------------------------------------------------------------
// Interrupts and firewall access, 0x0300
// ----------------------------------------------------------------------------
localparam [15:0] REG_IRQ_STATUS           = 16'h0300;
localparam [15:0] REG_IRQ_ENABLE           = 16'h0304;
localparam [15:0] REG_FW_ROW               = 16'h0380;
localparam [15:0] REG_FW_DATA_LO           = 16'h0384;
localparam [15:0] REG_FW_DATA_HI           = 16'h0388;
localparam [15:0] REG_FW_CMD               = 16'h038C;
localparam [15:0] REG_FW_STATUS            = 16'h0390;

// ----------------------------------------------------------------------------
// Event counters, 0x0400, counter i at + 4 * i
// ----------------------------------------------------------------------------
localparam [15:0] REG_CNT_CRC              = 16'h0400;
localparam [15:0] REG_CNT_SEQ              = 16'h0404;
localparam [15:0] REG_CNT_DUP              = 16'h0408;
localparam [15:0] REG_CNT_REPLAY           = 16'h040C;
localparam [15:0] REG_CNT_RETRAIN          = 16'h0410;
localparam [15:0] REG_CNT_MALFORMED        = 16'h0414;
localparam [15:0] REG_CNT_TRK_STALE        = 16'h0418;
localparam [15:0] REG_CNT_TIMEOUT          = 16'h041C;
localparam [15:0] REG_CNT_DENIED           = 16'h0420;
localparam [15:0] REG_CNT_NOWIN            = 16'h0424;
localparam [15:0] REG_CNT_DSTMIS           = 16'h0428;
localparam [15:0] REG_CNT_EXE_STALE        = 16'h042C;
localparam [15:0] REG_CNT_MGT_BAD          = 16'h0430;
localparam [15:0] REG_CNT_DECERR           = 16'h0434;
localparam [15:0] REG_CNT_SLVERR           = 16'h0438;
localparam [15:0] REG_CNT_ATTACH           = 16'h043C;
localparam [15:0] REG_CNT_DETACH           = 16'h0440;
localparam [15:0] REG_CNT_STRAY            = 16'h0444;
localparam [15:0] REG_CNT_NTF_SENT         = 16'h0448;
localparam [15:0] REG_CNT_NTF_RESENT       = 16'h044C;
localparam [15:0] REG_CNT_NTF_TMO          = 16'h0450;

// Counter index, address = REG_CNT_CRC + 4 * index
localparam integer CNT_CRC                 = 0;
localparam integer CNT_SEQ                 = 1;
localparam integer CNT_DUP                 = 2;
localparam integer CNT_REPLAY              = 3;
localparam integer CNT_RETRAIN             = 4;
localparam integer CNT_MALFORMED           = 5;
localparam integer CNT_TRK_STALE           = 6;
localparam integer CNT_TIMEOUT             = 7;
localparam integer CNT_DENIED              = 8;
localparam integer CNT_NOWIN               = 9;
localparam integer CNT_DSTMIS              = 10;
localparam integer CNT_EXE_STALE           = 11;
localparam integer CNT_MGT_BAD             = 12;
localparam integer CNT_DECERR              = 13;
localparam integer CNT_SLVERR              = 14;
localparam integer CNT_ATTACH              = 15;
localparam integer CNT_DETACH              = 16;
localparam integer CNT_STRAY               = 17;
localparam integer CNT_NTF_SENT            = 18;
localparam integer CNT_NTF_RESENT          = 19;
localparam integer CNT_NTF_TMO             = 20;
localparam integer CNT_NUM                 = 21;
localparam integer CNT_W                   = 16;

// ----------------------------------------------------------------------------
// Outbound windows, 0x0800, window w at + w * REG_OBW_STRIDE
// ----------------------------------------------------------------------------
localparam [15:0] REG_OBW_CTRL             = 16'h0800;
localparam [15:0] REG_OBW_LBASE_LO         = 16'h0804;
localparam [15:0] REG_OBW_LBASE_HI         = 16'h0808;
localparam [15:0] REG_OBW_RBASE_LO         = 16'h080C;
localparam [15:0] REG_OBW_RBASE_HI         = 16'h0810;
localparam [15:0] REG_OBW_STRIDE           = 16'h0020;

// ----------------------------------------------------------------------------
// Inbound windows, 0x0C00, window w at + w * REG_IBW_STRIDE
// ----------------------------------------------------------------------------
localparam [15:0] REG_IBW_CTRL             = 16'h0C00;
localparam [15:0] REG_IBW_BASE_LO          = 16'h0C04;
localparam [15:0] REG_IBW_BASE_HI          = 16'h0C08;
localparam [15:0] REG_IBW_STRIDE           = 16'h0010;

// ----------------------------------------------------------------------------
// Mapped words per group, counted from the first register of the group
// ----------------------------------------------------------------------------
localparam integer REG_DEV_WORDS           = 7;
localparam integer REG_NTF_WORDS           = 6;
localparam integer REG_TMR_WORDS           = 8;
localparam integer REG_IRQ_WORDS           = 2;
localparam integer REG_FW_WORDS            = 5;
localparam integer REG_OBW_WORDS           = 5;
localparam integer REG_IBW_WORDS           = 3;

// ----------------------------------------------------------------------------
// Fields
// ----------------------------------------------------------------------------
// DEV_VENDOR and DEV_VERSION
localparam integer DEV_VENDOR_ID_LSB       = 0;
localparam integer DEV_VENDOR_ID_W         = 16;
localparam integer DEV_CLASS_LSB           = 16;
localparam integer DEV_CLASS_W             = 16;
localparam integer DEV_VERSION_LSB         = 0;
localparam integer DEV_VERSION_W           = 16;
localparam integer DEV_PORTS_LSB           = 16;
localparam integer DEV_PORTS_W             = 8;

// DEV_ID
localparam integer DEV_ID_NODE_LSB         = 0;
localparam integer DEV_ID_NODE_W           = 10;

// EVT_STATUS
localparam integer EVT_ATTACH_LSB          = 0;
localparam integer EVT_ATTACH_W            = 8;
localparam integer EVT_DETACH_LSB          = 8;
localparam integer EVT_DETACH_W            = 8;
localparam integer EVT_STATE_LSB           = 16;
localparam integer EVT_STATE_W             = 3;

// LINK_CTRL and LINK_STATUS
localparam integer LINK_CTRL_EN            = 0;
localparam integer LINK_STATUS_STATE_LSB   = 0;
localparam integer LINK_STATUS_STATE_W     = 3;

// NTF_ROUTE0..3 hold the route length byte and 15 route bytes, byte k of
// the 16 at bits [8(k mod 4) +: 8] of NTF_ROUTE(k / 4)
localparam integer NTF_ROUTE_LEN_LSB       = 0;
localparam integer NTF_ROUTE_LEN_W         = 8;
localparam integer NTF_ROUTE_NODE_LSB      = 8;
localparam integer NTF_ROUTE_NODE_W        = 10;
localparam integer NTF_TIMING_INTERVAL_LSB = 0;
localparam integer NTF_TIMING_INTERVAL_W   = 16;
localparam integer NTF_TIMING_TIMEOUT_LSB  = 16;
localparam integer NTF_TIMING_TIMEOUT_W    = 16;
localparam integer NTF_TIME_UNIT_W         = 10;

// Notification value: EVT_STATUS counts after the event, and its kind
localparam integer NTF_VALUE_EVENT         = 16;

// Timing registers, each field at bit 0 unless given
localparam integer TMO_TICK_W              = 24;
localparam integer ABORT_BOUND_W           = 24;
localparam integer QUARANTINE_W            = 16;
localparam integer REPLAY_TMO_W            = 16;
localparam integer RETRAIN_LIMIT_W         = 4;
localparam integer RETRAIN_TMO_W           = 24;
localparam integer ACK_COAL_COUNT_LSB      = 0;
localparam integer ACK_COAL_COUNT_W        = 8;
localparam integer ACK_COAL_TIMER_LSB      = 8;
localparam integer ACK_COAL_TIMER_W        = 8;
localparam integer PARAM_INTERVAL_W        = 12;

// IRQ_STATUS and IRQ_ENABLE bits
localparam integer IRQ_ATTACH              = 0;
localparam integer IRQ_DETACH              = 1;
localparam integer IRQ_RETRAIN             = 2;
localparam integer IRQ_FW_DONE             = 3;
localparam integer IRQ_TIMEOUT             = 4;
localparam integer IRQ_DENIED              = 5;
localparam integer IRQ_NOWIN               = 6;
localparam integer IRQ_DSTMIS              = 7;
localparam integer IRQ_MALFORMED           = 8;
localparam integer IRQ_MGT_BAD             = 9;
localparam integer IRQ_AXI_ERR             = 10;
localparam integer IRQ_CRC                 = 11;
localparam integer IRQ_NTF_TMO             = 12;
localparam integer IRQ_ABORT               = 13;
localparam integer IRQ_STALE               = 14;
localparam integer IRQ_W                   = 15;

// Firewall access
localparam integer FW_ROW_IDX_W            = 10;
localparam integer FW_CMD_START            = 0;
localparam integer FW_CMD_WRITE            = 1;
localparam integer FW_STATUS_BUSY          = 0;
localparam integer FW_STATUS_DONE          = 1;

// Window CTRL, both directions (DST outbound only)
localparam integer WIN_CTRL_EN             = 0;
localparam integer WIN_CTRL_SIZE_LSB       = 8;
localparam integer WIN_CTRL_SIZE_W         = 6;
localparam integer OBW_CTRL_DST_LSB        = 16;
localparam integer OBW_CTRL_DST_W          = 10;
localparam integer WIN_SIZE_MIN            = 12;
localparam integer WIN_SIZE_MAX            = 47;

// Window base words: LO holds address bits [31:12] in place, HI bits [47:32]
localparam integer WIN_BASE_LO_LSB         = 12;
localparam integer WIN_BASE_LO_W           = 20;
localparam integer WIN_BASE_HI_LSB         = 0;
localparam integer WIN_BASE_HI_W           = 16;

// ----------------------------------------------------------------------------
// Device descriptor constants
// ----------------------------------------------------------------------------
localparam [15:0] DEV_VENDOR_ID_VAL        = 16'h0D51;
localparam [15:0] DEV_CLASS_VAL            = 16'h0003;
localparam [15:0] DEV_VERSION_VAL          = 16'h0100;
localparam [7:0] DEV_PORTS_VAL             = 8'd1;

// ----------------------------------------------------------------------------
// Reset values of whole registers
// ----------------------------------------------------------------------------
localparam [31:0] RST_DEV_ID               = 32'hFFFF_FFFF;
localparam [31:0] RST_PORT_OWNER           = 32'h0000_0000;
localparam [31:0] RST_LINK_CTRL            = 32'h0000_0001;
localparam [31:0] RST_NTF_REG              = 32'h0000_0000;
localparam [31:0] RST_NTF_ROUTE            = 32'h0000_0000;
localparam [31:0] RST_NTF_TIMING           = 32'h0400_0040;
localparam [31:0] RST_TMO_TICK             = 32'h0000_4000;
localparam [31:0] RST_ABORT_BOUND          = 32'h0001_0000;
localparam [31:0] RST_QUARANTINE           = 32'h0000_1000;
localparam [31:0] RST_REPLAY_TMO           = 32'h0000_0400;
localparam [31:0] RST_RETRAIN_LIMIT        = 32'h0000_0008;
localparam [31:0] RST_RETRAIN_TMO          = 32'h0007_5300;
localparam [31:0] RST_ACK_COAL             = 32'h0000_4020;
localparam [31:0] RST_PARAM_INTERVAL       = 32'h0000_0100;
localparam [31:0] RST_IRQ_STATUS           = 32'h0000_0000;
localparam [31:0] RST_IRQ_ENABLE           = 32'h0000_0000;
localparam [31:0] RST_FW_ROW               = 32'h0000_0000;
localparam [31:0] RST_FW_DATA              = 32'h0000_0000;
localparam [31:0] RST_FW_CMD               = 32'h0000_0000;
localparam [31:0] RST_CNT                  = 32'h0000_0000;
localparam [31:0] RST_WIN_CTRL             = 32'h0000_0C00;
localparam [31:0] RST_WIN_BASE             = 32'h0000_0000;

// ----------------------------------------------------------------------------
// Access types, as decoded for the management port
// ----------------------------------------------------------------------------
localparam integer ACC_W                   = 3;
localparam [2:0] ACC_RO                    = 3'd0;
localparam [2:0] ACC_RW                    = 3'd1;
localparam [2:0] ACC_CLAIM                 = 3'd2;
localparam [2:0] ACC_RC                    = 3'd3;
localparam [2:0] ACC_W1C                   = 3'd4;
localparam [2:0] ACC_FW                    = 3'd5;
localparam [2:0] ACC_FWCMD                 = 3'd6;
