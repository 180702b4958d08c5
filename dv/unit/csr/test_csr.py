# ============================================================================
# test_csr.py : pytest entry for the dsl_csr unit tests
# ============================================================================
import re
from pathlib import Path

import pytest
from sim import REPO_ROOT, build_and_test

from csr_model import BY_NAME, CNT_MAX, COUNTERS, IRQ_BITS

HERE = Path(__file__).resolve().parent
SOURCES = [
    "rtl/dsl_csr.v",
    "rtl/dsl_csr_rd.v",
    "rtl/dsl_csr_win.v",
    "rtl/dsl_csr_win_ob.v",
    "rtl/dsl_csr_win_ib.v",
    "rtl/dsl_csr_cnt.v",
    "rtl/dsl_csr_mgt.v",
]

TESTS = [
    "test_reset_values",
    "test_rw_access",
    "test_pstrb",
    "test_counters",
    "test_interrupts",
    "test_irq_event_classes",
    "test_firewall",
    "test_mgt_ops",
    "test_mgt_back_to_back",
    "test_mgt_random",
    "test_apb_mgt_race",
    "test_apb_mgt_window_race",
    "test_cfg_outputs",
    "test_reset_first_cycle",
    "test_first_cycle_reads",
    "test_reset_mid_traffic",
    "test_random_mix",
    "test_obw_write_strobes",
    "test_ibw_write_strobes",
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
    """Every localparam of the include file. A statement whose value is not a
    plain number fails the test, so no name escapes the comparison."""
    values = {}
    text = re.sub(r"//[^\n]*", "", path.read_text())
    statements = re.findall(r"\blocalparam\b[^;]*;", text)
    pattern = re.compile(r"localparam\s+(?:integer|\[[^\]]+\])\s+(\w+)\s*=\s*([^;]+);")
    for statement in statements:
        match = pattern.fullmatch(statement.strip())
        assert match, f"{path.name}: cannot parse {statement!r}"
        name, value = match.groups()
        value = value.strip().replace("_", "")
        sized = re.fullmatch(r"\d+'([hdb])([0-9A-Fa-f]+)", value)
        if sized:
            values[name] = int(sized.group(2), {"h": 16, "d": 10, "b": 2}[sized.group(1)])
        else:
            assert re.fullmatch(r"\d+", value), f"{path.name}: {name} = {value} is not a number"
            values[name] = int(value)
    assert values, f"{path.name}: no localparam found"
    return values


def _defines(path):
    """Every macro of the C header except its include guard. A macro that
    names another one takes its value."""
    values = {}
    aliases = {}
    text = re.sub(r"/\*.*?\*/", "", path.read_text(), flags=re.DOTALL)
    for line in text.splitlines():
        line = line.strip()
        if not line.startswith("#define"):
            continue
        match = re.fullmatch(r"#define\s+(DSL_\w+)\s+(0x[0-9A-Fa-f]+|\d+)u?", line)
        alias = re.fullmatch(r"#define\s+(DSL_\w+)\s+(DSL_\w+)", line)
        if alias:
            aliases[alias.group(1)] = alias.group(2)
            continue
        if match is None:
            # The include guard and the address helpers carry no value
            helper = re.match(r"#define\s+DSL_\w+\(", line)
            guard = re.fullmatch(r"#define\s+DSL_REGS_H", line)
            assert helper or guard, f"dsl_regs.h: cannot parse {line!r}"
            continue
        values[match.group(1)] = int(match.group(2), 0)
    for name, target in aliases.items():
        assert target in values, f"dsl_regs.h: {name} names {target}, which has no value"
        values[name] = values[target]
    assert values, "dsl_regs.h: no macro found"
    return values


# Software access codes and the reset values of read-only registers, which
# the RTL builds from field values, exist in the C header only; test_header.py
# of dv/top checks them against the register chapter
HEADER_ONLY = {
    "DSL_RST_DEV_VENDOR",
    "DSL_RST_DEV_VERSION",
    "DSL_RST_EVT_STATUS",
    "DSL_RST_LINK_STATUS",
    "DSL_RST_FW_STATUS",
}


def test_c_header_matches_include():
    """sw/dsl_regs.h and rtl/include/dsl_regs.vh carry the same names with the
    same values: every offset, field position, width and reset value."""
    params = _localparams(REPO_ROOT / "rtl" / "include" / "dsl_regs.vh")
    defines = _defines(REPO_ROOT / "sw" / "dsl_regs.h")
    problems = []
    for name, value in sorted(params.items()):
        got = defines.get(f"DSL_{name}")
        if got != value:
            problems.append(f"DSL_{name} is {got}, dsl_regs.vh has {value:#x}")
    for name in sorted(defines):
        if name.startswith("DSL_ACC_") or name in HEADER_ONLY:
            continue
        if name[len("DSL_"):] not in params:
            problems.append(f"{name} has no localparam in dsl_regs.vh")
    assert not problems, "\n".join(problems)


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
    for name, (bit, _) in IRQ_BITS.items():
        expected[f"IRQ_{name}"] = bit
    expected["IRQ_W"] = max(bit for bit, _ in IRQ_BITS.values()) + 1
    expected["CNT_NUM"] = len(COUNTERS)
    expected["CNT_W"] = CNT_MAX.bit_length()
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
