/* ============================================================================
 * dsl_regs.h : Dardanelles-SUL register map for software
 * ============================================================================
 */
#ifndef DSL_REGS_H
#define DSL_REGS_H

/* APB and management register space, 32-bit registers, word aligned. */

#define DSL_REG_ADDR_W                       16
#define DSL_REG_DATA_W                       32

/* ------------------------------------------------------------------------ */
/* Device and link, 0x0000 */
/* ------------------------------------------------------------------------ */
#define DSL_REG_DEV_VENDOR                   0x0000u
#define DSL_REG_DEV_VERSION                  0x0004u
#define DSL_REG_DEV_ID                       0x0008u
#define DSL_REG_PORT_OWNER                   0x000Cu
#define DSL_REG_EVT_STATUS                   0x0010u
#define DSL_REG_LINK_CTRL                    0x0014u
#define DSL_REG_LINK_STATUS                  0x0018u

/* ------------------------------------------------------------------------ */
/* Notification table, 0x0100, entry n at + n * REG_NTF_STRIDE */
/* ------------------------------------------------------------------------ */
#define DSL_REG_NTF_REG                      0x0100u
#define DSL_REG_NTF_ROUTE0                   0x0104u
#define DSL_REG_NTF_ROUTE1                   0x0108u
#define DSL_REG_NTF_ROUTE2                   0x010Cu
#define DSL_REG_NTF_ROUTE3                   0x0110u
#define DSL_REG_NTF_TIMING                   0x0114u
#define DSL_REG_NTF_STRIDE                   0x0020u
#define DSL_NTF_ENTRIES                      4
#define DSL_NTF_ROUTE_WORDS                  4

/* ------------------------------------------------------------------------ */
/* Link and tag timing, 0x0200 */
/* ------------------------------------------------------------------------ */
#define DSL_REG_TMO_TICK                     0x0200u
#define DSL_REG_ABORT_BOUND                  0x0204u
#define DSL_REG_QUARANTINE                   0x0208u
#define DSL_REG_REPLAY_TMO                   0x020Cu
#define DSL_REG_RETRAIN_LIMIT                0x0210u
#define DSL_REG_RETRAIN_TMO                  0x0214u
#define DSL_REG_ACK_COAL                     0x0218u
#define DSL_REG_PARAM_INTERVAL               0x021Cu

/* ------------------------------------------------------------------------ */
/* Interrupts and firewall access, 0x0300 */
/* ------------------------------------------------------------------------ */
#define DSL_REG_IRQ_STATUS                   0x0300u
#define DSL_REG_IRQ_ENABLE                   0x0304u
#define DSL_REG_FW_ROW                       0x0380u
#define DSL_REG_FW_DATA_LO                   0x0384u
#define DSL_REG_FW_DATA_HI                   0x0388u
#define DSL_REG_FW_CMD                       0x038Cu
#define DSL_REG_FW_STATUS                    0x0390u

/* ------------------------------------------------------------------------ */
/* Event counters, 0x0400, counter i at + 4 * i */
/* ------------------------------------------------------------------------ */
#define DSL_REG_CNT_CRC                      0x0400u
#define DSL_REG_CNT_SEQ                      0x0404u
#define DSL_REG_CNT_DUP                      0x0408u
#define DSL_REG_CNT_REPLAY                   0x040Cu
#define DSL_REG_CNT_RETRAIN                  0x0410u
#define DSL_REG_CNT_MALFORMED                0x0414u
#define DSL_REG_CNT_TRK_STALE                0x0418u
#define DSL_REG_CNT_TIMEOUT                  0x041Cu
#define DSL_REG_CNT_DENIED                   0x0420u
#define DSL_REG_CNT_NOWIN                    0x0424u
#define DSL_REG_CNT_DSTMIS                   0x0428u
#define DSL_REG_CNT_EXE_STALE                0x042Cu
#define DSL_REG_CNT_MGT_BAD                  0x0430u
#define DSL_REG_CNT_DECERR                   0x0434u
#define DSL_REG_CNT_SLVERR                   0x0438u
#define DSL_REG_CNT_ATTACH                   0x043Cu
#define DSL_REG_CNT_DETACH                   0x0440u
#define DSL_REG_CNT_STRAY                    0x0444u
#define DSL_REG_CNT_NTF_SENT                 0x0448u
#define DSL_REG_CNT_NTF_RESENT               0x044Cu
#define DSL_REG_CNT_NTF_TMO                  0x0450u

/* Counter index, address = REG_CNT_CRC + 4 * index */
#define DSL_CNT_CRC                          0
#define DSL_CNT_SEQ                          1
#define DSL_CNT_DUP                          2
#define DSL_CNT_REPLAY                       3
#define DSL_CNT_RETRAIN                      4
#define DSL_CNT_MALFORMED                    5
#define DSL_CNT_TRK_STALE                    6
#define DSL_CNT_TIMEOUT                      7
#define DSL_CNT_DENIED                       8
#define DSL_CNT_NOWIN                        9
#define DSL_CNT_DSTMIS                       10
#define DSL_CNT_EXE_STALE                    11
#define DSL_CNT_MGT_BAD                      12
#define DSL_CNT_DECERR                       13
#define DSL_CNT_SLVERR                       14
#define DSL_CNT_ATTACH                       15
#define DSL_CNT_DETACH                       16
#define DSL_CNT_STRAY                        17
#define DSL_CNT_NTF_SENT                     18
#define DSL_CNT_NTF_RESENT                   19
#define DSL_CNT_NTF_TMO                      20
#define DSL_CNT_NUM                          21
#define DSL_CNT_W                            16

/* ------------------------------------------------------------------------ */
/* Outbound windows, 0x0800, window w at + w * REG_OBW_STRIDE */
/* ------------------------------------------------------------------------ */
#define DSL_REG_OBW_CTRL                     0x0800u
#define DSL_REG_OBW_LBASE_LO                 0x0804u
#define DSL_REG_OBW_LBASE_HI                 0x0808u
#define DSL_REG_OBW_RBASE_LO                 0x080Cu
#define DSL_REG_OBW_RBASE_HI                 0x0810u
#define DSL_REG_OBW_STRIDE                   0x0020u

/* ------------------------------------------------------------------------ */
/* Inbound windows, 0x0C00, window w at + w * REG_IBW_STRIDE */
/* ------------------------------------------------------------------------ */
#define DSL_REG_IBW_CTRL                     0x0C00u
#define DSL_REG_IBW_BASE_LO                  0x0C04u
#define DSL_REG_IBW_BASE_HI                  0x0C08u
#define DSL_REG_IBW_STRIDE                   0x0010u

/* ------------------------------------------------------------------------ */
/* Mapped words per group, counted from the first register of the group */
/* ------------------------------------------------------------------------ */
#define DSL_REG_DEV_WORDS                    7
#define DSL_REG_NTF_WORDS                    6
#define DSL_REG_TMR_WORDS                    8
#define DSL_REG_IRQ_WORDS                    2
#define DSL_REG_FW_WORDS                     5
#define DSL_REG_OBW_WORDS                    5
#define DSL_REG_IBW_WORDS                    3

/* ------------------------------------------------------------------------ */
/* Fields */
/* ------------------------------------------------------------------------ */
/* DEV_VENDOR and DEV_VERSION */
#define DSL_DEV_VENDOR_ID_LSB                0
#define DSL_DEV_VENDOR_ID_W                  16
#define DSL_DEV_CLASS_LSB                    16
#define DSL_DEV_CLASS_W                      16
#define DSL_DEV_VERSION_LSB                  0
#define DSL_DEV_VERSION_W                    16
#define DSL_DEV_PORTS_LSB                    16
#define DSL_DEV_PORTS_W                      8

/* DEV_ID */
#define DSL_DEV_ID_NODE_LSB                  0
#define DSL_DEV_ID_NODE_W                    10

/* EVT_STATUS */
#define DSL_EVT_ATTACH_LSB                   0
#define DSL_EVT_ATTACH_W                     8
#define DSL_EVT_DETACH_LSB                   8
#define DSL_EVT_DETACH_W                     8
#define DSL_EVT_STATE_LSB                    16
#define DSL_EVT_STATE_W                      3

/* LINK_CTRL and LINK_STATUS */
#define DSL_LINK_CTRL_EN                     0
#define DSL_LINK_STATUS_STATE_LSB            0
#define DSL_LINK_STATUS_STATE_W              3

/* NTF_ROUTE0..3 hold the route length byte and 15 route bytes, byte k of */
/* the 16 at bits [8(k mod 4) +: 8] of NTF_ROUTE(k / 4) */
#define DSL_NTF_ROUTE_LEN_LSB                0
#define DSL_NTF_ROUTE_LEN_W                  8
#define DSL_NTF_ROUTE_NODE_LSB               8
#define DSL_NTF_ROUTE_NODE_W                 10
#define DSL_NTF_TIMING_INTERVAL_LSB          0
#define DSL_NTF_TIMING_INTERVAL_W            16
#define DSL_NTF_TIMING_TIMEOUT_LSB           16
#define DSL_NTF_TIMING_TIMEOUT_W             16
#define DSL_NTF_TIME_UNIT_W                  10

/* Notification value: EVT_STATUS counts after the event, and its kind */
#define DSL_NTF_VALUE_EVENT                  16

/* Timing registers, each field at bit 0 unless given */
#define DSL_TMO_TICK_W                       24
#define DSL_ABORT_BOUND_W                    24
#define DSL_QUARANTINE_W                     16
#define DSL_REPLAY_TMO_W                     16
#define DSL_RETRAIN_LIMIT_W                  4
#define DSL_RETRAIN_TMO_W                    24
#define DSL_ACK_COAL_COUNT_LSB               0
#define DSL_ACK_COAL_COUNT_W                 8
#define DSL_ACK_COAL_TIMER_LSB               8
#define DSL_ACK_COAL_TIMER_W                 8
#define DSL_PARAM_INTERVAL_W                 12

/* IRQ_STATUS and IRQ_ENABLE bits */
#define DSL_IRQ_ATTACH                       0
#define DSL_IRQ_DETACH                       1
#define DSL_IRQ_RETRAIN                      2
#define DSL_IRQ_FW_DONE                      3
#define DSL_IRQ_TIMEOUT                      4
#define DSL_IRQ_DENIED                       5
#define DSL_IRQ_NOWIN                        6
#define DSL_IRQ_DSTMIS                       7
#define DSL_IRQ_MALFORMED                    8
#define DSL_IRQ_MGT_BAD                      9
#define DSL_IRQ_AXI_ERR                      10
#define DSL_IRQ_CRC                          11
#define DSL_IRQ_NTF_TMO                      12
#define DSL_IRQ_ABORT                        13
#define DSL_IRQ_STALE                        14
#define DSL_IRQ_W                            15

/* Firewall access */
#define DSL_FW_ROW_IDX_W                     10
#define DSL_FW_CMD_START                     0
#define DSL_FW_CMD_WRITE                     1
#define DSL_FW_STATUS_BUSY                   0
#define DSL_FW_STATUS_DONE                   1

/* Window CTRL, both directions (DST outbound only) */
#define DSL_WIN_CTRL_EN                      0
#define DSL_WIN_CTRL_SIZE_LSB                8
#define DSL_WIN_CTRL_SIZE_W                  6
#define DSL_OBW_CTRL_DST_LSB                 16
#define DSL_OBW_CTRL_DST_W                   10
#define DSL_WIN_SIZE_MIN                     12
#define DSL_WIN_SIZE_MAX                     47

/* Window base words: LO holds address bits [31:12] in place, HI bits [47:32] */
#define DSL_WIN_BASE_LO_LSB                  12
#define DSL_WIN_BASE_LO_W                    20
#define DSL_WIN_BASE_HI_LSB                  0
#define DSL_WIN_BASE_HI_W                    16

/* ------------------------------------------------------------------------ */
/* Device descriptor constants */
/* ------------------------------------------------------------------------ */
#define DSL_DEV_VENDOR_ID_VAL                0x0D51u
#define DSL_DEV_CLASS_VAL                    0x0003u
#define DSL_DEV_VERSION_VAL                  0x0100u
#define DSL_DEV_PORTS_VAL                    1u

/* ------------------------------------------------------------------------ */
/* Reset values of whole registers */
/* ------------------------------------------------------------------------ */
#define DSL_RST_DEV_VENDOR                   0x00030D51u
#define DSL_RST_DEV_VERSION                  0x00010100u
#define DSL_RST_DEV_ID                       0xFFFFFFFFu
#define DSL_RST_PORT_OWNER                   0x00000000u
#define DSL_RST_LINK_CTRL                    0x00000001u
#define DSL_RST_EVT_STATUS                   0x00000000u
#define DSL_RST_LINK_STATUS                  0x00000000u
#define DSL_RST_NTF_REG                      0x00000000u
#define DSL_RST_NTF_ROUTE                    0x00000000u
#define DSL_RST_NTF_TIMING                   0x04000040u
#define DSL_RST_TMO_TICK                     0x00004000u
#define DSL_RST_ABORT_BOUND                  0x00010000u
#define DSL_RST_QUARANTINE                   0x00001000u
#define DSL_RST_REPLAY_TMO                   0x00000400u
#define DSL_RST_RETRAIN_LIMIT                0x00000008u
#define DSL_RST_RETRAIN_TMO                  0x00075300u
#define DSL_RST_ACK_COAL                     0x00004020u
#define DSL_RST_PARAM_INTERVAL               0x00000100u
#define DSL_RST_IRQ_STATUS                   0x00000000u
#define DSL_RST_IRQ_ENABLE                   0x00000000u
#define DSL_RST_FW_ROW                       0x00000000u
#define DSL_RST_FW_DATA                      0x00000000u
#define DSL_RST_FW_CMD                       0x00000000u
#define DSL_RST_FW_STATUS                    0x00000000u
#define DSL_RST_CNT                          0x00000000u
#define DSL_RST_WIN_CTRL                     0x00000C00u
#define DSL_RST_WIN_BASE                     0x00000000u

/* ------------------------------------------------------------------------ */
/* Access types, as decoded for the management port */
/* ------------------------------------------------------------------------ */
#define DSL_ACC_W                            3
#define DSL_ACC_RO                           0u
#define DSL_ACC_RW                           1u
#define DSL_ACC_CLAIM                        2u
#define DSL_ACC_RC                           3u
#define DSL_ACC_W1C                          4u
#define DSL_ACC_FW                           5u
#define DSL_ACC_FWCMD                        6u

/* Access type of each register */
#define DSL_ACC_DEV_VENDOR                   DSL_ACC_RO
#define DSL_ACC_DEV_VERSION                  DSL_ACC_RO
#define DSL_ACC_DEV_ID                       DSL_ACC_RW
#define DSL_ACC_PORT_OWNER                   DSL_ACC_CLAIM
#define DSL_ACC_EVT_STATUS                   DSL_ACC_RO
#define DSL_ACC_LINK_CTRL                    DSL_ACC_RW
#define DSL_ACC_LINK_STATUS                  DSL_ACC_RO
#define DSL_ACC_NTF_REG                      DSL_ACC_CLAIM
#define DSL_ACC_NTF_ROUTE                    DSL_ACC_RW
#define DSL_ACC_NTF_TIMING                   DSL_ACC_RW
#define DSL_ACC_TMO_TICK                     DSL_ACC_RW
#define DSL_ACC_ABORT_BOUND                  DSL_ACC_RW
#define DSL_ACC_QUARANTINE                   DSL_ACC_RW
#define DSL_ACC_REPLAY_TMO                   DSL_ACC_RW
#define DSL_ACC_RETRAIN_LIMIT                DSL_ACC_RW
#define DSL_ACC_RETRAIN_TMO                  DSL_ACC_RW
#define DSL_ACC_ACK_COAL                     DSL_ACC_RW
#define DSL_ACC_PARAM_INTERVAL               DSL_ACC_RW
#define DSL_ACC_IRQ_STATUS                   DSL_ACC_W1C
#define DSL_ACC_IRQ_ENABLE                   DSL_ACC_RW
#define DSL_ACC_FW_ROW                       DSL_ACC_FW
#define DSL_ACC_FW_DATA                      DSL_ACC_FW
#define DSL_ACC_FW_CMD                       DSL_ACC_FWCMD
#define DSL_ACC_FW_STATUS                    DSL_ACC_RO
#define DSL_ACC_CNT                          DSL_ACC_RC
#define DSL_ACC_WIN_CTRL                     DSL_ACC_RW
#define DSL_ACC_WIN_BASE                     DSL_ACC_RW

/* ------------------------------------------------------------------------ */
/* Addresses of table entries */
/* ------------------------------------------------------------------------ */
#define DSL_NTF(reg, n)  ((reg) + (n) * DSL_REG_NTF_STRIDE)
#define DSL_OBW(reg, w)  ((reg) + (w) * DSL_REG_OBW_STRIDE)
#define DSL_IBW(reg, w)  ((reg) + (w) * DSL_REG_IBW_STRIDE)
#define DSL_CNT(i)       (DSL_REG_CNT_CRC + 4u * (i))

#endif /* DSL_REGS_H */
