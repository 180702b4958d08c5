# ============================================================================
# test_csr.py : pytest entry for the dsl_csr unit tests
# ============================================================================
import re
from pathlib import Path

import pytest
from sim import REPO_ROOT, build_and_test

from csr_model import BY_NAME, COUNTERS

HERE = Path(__file__).resolve().parent
SOURCES = [
    "rtl/dsl_csr.v",
    "rtl/dsl_csr_rd.v",
    "rtl/dsl_csr_win.v",
    "rtl/dsl_csr_cnt.v",
    "rtl/dsl_csr_mgt.v",
]

TESTS = [
    "test_reset_values",
    "test_rw_access",
    "test_pstrb",
    "test_counters",
    "test_interrupts",
    "test_firewall",
    "test_mgt_ops",
    "test_mgt_back_to_back",
    "test_mgt_random",
    "test_apb_mgt_race",
    "test_cfg_outputs",
    "test_reset_first_cycle",
    "test_reset_mid_traffic",
    "test_random_mix",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_csr(testcase):
    build_and_test(
        toplevel="dsl_csr",
        sources=SOURCES,
        test_module="csr_tests",
        test_dir=HERE,
        testcase=testcase,
    )


def test_csr_counter_saturation():
    # Preloading a counter jumps it, so the checker's step assertion is off
    build_and_test(
        toplevel="dsl_csr",
        sources=SOURCES,
        test_module="csr_tests",
        test_dir=HERE,
        testcase="test_counter_saturation",
        plusargs=["+dsl_csr_cnt_preload"],
    )


def _localparams(path):
    values = {}
    pattern = re.compile(r"localparam\s+(?:integer|\[[^\]]+\])\s+(\w+)\s*=\s*([^;]+);")
    for match in pattern.finditer(path.read_text()):
        name, text = match.groups()
        text = text.strip().replace("_", "")
        sized = re.fullmatch(r"\d+'([hdb])([0-9A-Fa-f]+)", text)
        if sized:
            values[name] = int(sized.group(2), {"h": 16, "d": 10, "b": 2}[sized.group(1)])
        elif re.fullmatch(r"\d+", text):
            values[name] = int(text)
    return values


def _defines(path):
    values = {}
    for match in re.finditer(r"#define\s+(DSL_\w+)\s+(0x[0-9A-Fa-f]+|\d+)u?\b", path.read_text()):
        values[match.group(1)] = int(match.group(2), 0)
    return values


def test_csr_headers_match_model():
    """The include file and the C header carry the addresses and reset values
    of the register chapter, as the model holds them."""
    params = _localparams(REPO_ROOT / "rtl" / "include" / "dsl_regs.vh")
    defines = _defines(REPO_ROOT / "sw" / "dsl_regs.h")
    expected = {}
    for name in ("DEV_VENDOR", "DEV_VERSION", "DEV_ID", "PORT_OWNER", "EVT_STATUS",
                 "LINK_CTRL", "LINK_STATUS", "TMO_TICK", "ABORT_BOUND", "QUARANTINE",
                 "REPLAY_TMO", "RETRAIN_LIMIT", "RETRAIN_TMO", "ACK_COAL", "PARAM_INTERVAL",
                 "IRQ_STATUS", "IRQ_ENABLE", "FW_ROW", "FW_DATA_LO", "FW_DATA_HI", "FW_CMD",
                 "FW_STATUS"):
        expected[f"REG_{name}"] = BY_NAME[name].addr
    expected["REG_NTF_REG"] = BY_NAME["NTF_REG0"].addr
    expected["REG_NTF_TIMING"] = BY_NAME["NTF_TIMING0"].addr
    expected["REG_NTF_STRIDE"] = BY_NAME["NTF_REG1"].addr - BY_NAME["NTF_REG0"].addr
    for k in range(4):
        expected[f"REG_NTF_ROUTE{k}"] = BY_NAME[f"NTF_ROUTE{k}_0"].addr
    for name in ("CTRL", "LBASE_LO", "LBASE_HI", "RBASE_LO", "RBASE_HI"):
        expected[f"REG_OBW_{name}"] = BY_NAME[f"OBW_{name}0"].addr
    expected["REG_OBW_STRIDE"] = BY_NAME["OBW_CTRL1"].addr - BY_NAME["OBW_CTRL0"].addr
    for name in ("CTRL", "BASE_LO", "BASE_HI"):
        expected[f"REG_IBW_{name}"] = BY_NAME[f"IBW_{name}0"].addr
    expected["REG_IBW_STRIDE"] = BY_NAME["IBW_CTRL1"].addr - BY_NAME["IBW_CTRL0"].addr
    for index, (name, _) in enumerate(COUNTERS):
        expected[f"REG_{name}"] = BY_NAME[name].addr
        expected[name] = index
    resets = {
        "RST_DEV_ID": "DEV_ID", "RST_PORT_OWNER": "PORT_OWNER", "RST_LINK_CTRL": "LINK_CTRL",
        "RST_NTF_REG": "NTF_REG0", "RST_NTF_ROUTE": "NTF_ROUTE0_0",
        "RST_NTF_TIMING": "NTF_TIMING0", "RST_TMO_TICK": "TMO_TICK",
        "RST_ABORT_BOUND": "ABORT_BOUND", "RST_QUARANTINE": "QUARANTINE",
        "RST_REPLAY_TMO": "REPLAY_TMO", "RST_RETRAIN_LIMIT": "RETRAIN_LIMIT",
        "RST_RETRAIN_TMO": "RETRAIN_TMO", "RST_ACK_COAL": "ACK_COAL",
        "RST_PARAM_INTERVAL": "PARAM_INTERVAL", "RST_IRQ_ENABLE": "IRQ_ENABLE",
        "RST_WIN_CTRL": "OBW_CTRL0", "RST_WIN_BASE": "OBW_LBASE_LO0",
    }
    for param, reg in resets.items():
        expected[param] = BY_NAME[reg].reset
    problems = []
    for name, value in expected.items():
        if params.get(name) != value:
            problems.append(f"dsl_regs.vh {name} = {params.get(name)}, expected {value:#x}")
        if defines.get(f"DSL_{name}") != value:
            problems.append(f"dsl_regs.h DSL_{name} = {defines.get('DSL_' + name)}, "
                            f"expected {value:#x}")
    for name, value in params.items():
        if defines.get(f"DSL_{name}") != value:
            problems.append(f"dsl_regs.h DSL_{name} differs from dsl_regs.vh")
    assert not problems, "\n".join(problems)
