# ============================================================================
# test_model_defs.py : include files against the specification's numbers
# ============================================================================
"""The numbers below are typed from the interface specification and the
register map, so a drift between the include files and the documents fails."""

from model import defs as D


def test_flit_header_fields():
    assert (D.FH_KIND, D.FH_SEQ_LSB, D.FH_ACK_LSB, D.FH_NAK) == (0, 1, 11, 21)
    assert (D.FH_CVC_LSB, D.FH_CCNT_LSB) == (22, 24)
    assert (D.VC_NONE, D.VC_REQ, D.VC_RSP, D.VC_MGT) == (0, 1, 2, 3)
    assert D.FLIT_BYTES == 128 and D.BODY_QUANTA == 15


def test_opcodes():
    expected = {
        "RD": 0x10, "WR": 0x11, "WRP": 0x12, "ATM": 0x13,
        "RD_RSP": 0x20, "WR_RSP": 0x21, "ATM_RSP": 0x22,
        "MGT_REQ": 0x30, "MGT_RSP": 0x31, "MGT_NTF": 0x32, "MGT_NTF_ACK": 0x33,
    }
    assert {name: D.PARAMS["OPC_" + name] for name in expected} == expected


def test_message_fields():
    assert (D.MQ_OPC_LSB, D.MQ_LEN_LSB, D.MQ_DST_LSB, D.MQ_SRC_LSB) == (0, 6, 12, 22)
    assert (D.RQ_TAG_LSB, D.RQ_GEN_LSB, D.RQ_NBM1_LSB, D.RQ_ATOP_LSB) == (32, 40, 44, 52)
    assert (D.RQ_SIZE_LSB, D.RQ_PROT_LSB, D.RQ_ADDR_LSB) == (58, 61, 64)
    assert (D.RQ_CACHE_LSB, D.RQ_QOS_LSB) == (112, 116)
    assert (D.RS_TAG_LSB, D.RS_GEN_LSB, D.RS_STAT_LSB, D.RS_OFFS_LSB) == (32, 40, 44, 46)
    assert (D.MG_PATH, D.MG_OP_LSB, D.MG_STAT_LSB, D.MG_TID_LSB) == (32, 33, 36, 48)
    assert (D.MG_MGR_LSB, D.MG_PADDR_LSB, D.MG_RLEN_LSB, D.MG_ROUTE_LSB) == (64, 96, 128, 136)
    assert D.MG_VALUE_LSB == 256 and D.MGT_MSG_QUANTA == 5


def test_ctrl_fields():
    assert D.CTRL_MAGIC == 0xD51C
    assert (D.CTRL_IDLE, D.CTRL_PARAM, D.CTRL_RESUME) == (1, 2, 3)
    assert (D.CQ_TYPE_LSB, D.CQ_STATE_LSB, D.CQ_EPOCH_LSB, D.CQ_PEPOCH_LSB) == (0, 4, 8, 16)
    assert (D.CP_VER_LSB, D.CP_CAP_LSB) == (64, 72)
    assert (D.CP_ADV_REQ_LSB, D.CP_ADV_RSP_LSB, D.CP_ADV_MGT_LSB) == (80, 89, 98)
    assert (D.CR_ACK_LSB, D.CR_ROUND, D.CR_ECHO) == (64, 74, 75)


def test_link_numbers():
    assert (D.LOSS_LIMIT, D.KEEPALIVE_IDLE, D.RESET_QUIET) == (1024, 256, 2048)
    assert (D.REQ_SLOTS, D.RSP_SLOTS, D.MGT_SLOTS) == (128, 256, 4)
    assert (D.SEQ_MOD, D.RPLY_DEPTH) == (1024, 256)


def test_registers():
    assert (D.REG_DEV_VENDOR, D.REG_DEV_ID, D.REG_PORT_OWNER, D.REG_LINK_CTRL) == (0, 8, 0xC, 0x14)
    assert D.ntf_reg(D.REG_NTF_TIMING, 3) == 0x0114 + 0x60
    assert D.obw_reg(D.REG_OBW_RBASE_HI, 31) == 0x0810 + 0x20 * 31
    assert D.ibw_reg(D.REG_IBW_BASE_HI, 2) == 0x0C08 + 0x20
    assert (D.REG_FW_ROW, D.REG_FW_CMD, D.REG_FW_STATUS) == (0x380, 0x38C, 0x390)
    assert D.counter_reg(D.CNT_DETACH) == 0x0440
    assert D.RST_RETRAIN_TMO == 480000 and D.RST_ACK_COAL == 0x4020
    assert D.RST_NTF_TIMING == 0x0400_0040 and D.RST_WIN_CTRL == 0x0C00
