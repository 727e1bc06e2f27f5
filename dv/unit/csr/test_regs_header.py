"""The C register header against the register map used by the register tests."""

from pathlib import Path
import shutil
import subprocess
import sys

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(HERE.parents[1] / "common"))
sys.path.insert(0, str(HERE))

from sim import BUILD  # noqa: E402
import tb_csr as regmap  # noqa: E402

CHECKS = {
    "HUM_ID": regmap.ID,
    "HUM_VERSION": regmap.VERSION,
    "HUM_BUILD": regmap.BUILD,
    "HUM_STATUS": regmap.STATUS,
    "HUM_INT_STATUS": regmap.INT_STATUS,
    "HUM_INT_ENABLE": regmap.INT_ENABLE,
    "HUM_COMMIT": regmap.COMMIT,
    "HUM_SHARED_SIZE": regmap.SHARED_SIZE,
    "HUM_HOST_QUOTA(3)": regmap.host_quota(3),
    "HUM_CNT_ADMIT": regmap.cnt_low(0),
    "HUM_CNT_DROP_LOSSY": regmap.cnt_low(1),
    "HUM_CNT_DROP_LOSSLESS": regmap.cnt_low(2),
    "HUM_CNT_MARK": regmap.cnt_low(3),
    "HUM_CNT_HIGH(HUM_CNT_ERROR)": regmap.cnt_low(4) + 4,
    "HUM_CLASS(7)": regmap.class_reg(7),
    "HUM_PC_HEADROOM(1, 5)": regmap.pc_headroom(1, 5),
    "HUM_PC_THRESH(1, 7)": regmap.pc_thresh(1, 7),
    "HUM_FUNC(259)": regmap.func_reg(259),
    "HUM_INT_DESC_OVF | HUM_INT_PCIE_OVF(3) | HUM_INT_COMMIT": 0x8101,
    "HUM_FUNC_ENABLE | HUM_FIELD(9, HUM_FUNC_ALPHA_SHIFT, HUM_FUNC_ALPHA_MASK)"
    " | HUM_FIELD(255, HUM_FUNC_WEIGHT_SHIFT, HUM_FUNC_WEIGHT_MASK) | 0xFFFF": 0x89FFFFFF,
    "HUM_CLASS_STRICT | HUM_CLASS_ECN_EN": 3 << 24,
    "HUM_PC_HEADROOM_LOSSLESS": 1 << 31,
    "HUM_FIELD(0x1234, HUM_PC_THRESH_XON_SHIFT, HUM_PC_THRESH_XON_MASK)": 0x12340000,
    "HUM_WDOG_TICK": regmap.WDOG_TICK,
    "HUM_WDOG_LIMIT": regmap.WDOG_LIMIT,
    "HUM_WDOG_RECOVERY": regmap.WDOG_RECOVERY,
    "HUM_WDOG_STATUS": regmap.WDOG_STATUS,
    "HUM_REP_LIMIT": regmap.REP_LIMIT,
    "HUM_REP_CELLS": regmap.REP_CELLS,
    "HUM_TX_TOKEN_PERIOD": regmap.TX_TOKEN_PERIOD,
    "HUM_CNT_WDOG_DROP": regmap.cnt_low(5),
    "HUM_CNT_HIGH(HUM_CNT_TX_ERROR)": regmap.cnt_low(6) + 4,
    "HUM_TX_CLASS(7)": regmap.tx_class(7),
    "HUM_TX_PC_CAP(1, 6)": regmap.tx_pc_cap(1, 6),
    "HUM_TX_FUNC(259)": regmap.tx_func(259),
    "HUM_TX_RATE(258)": regmap.tx_rate(258),
    "HUM_INT_WDOG | HUM_INT_WDOG_END": 0x28,
    "HUM_FIELD(2079, HUM_WDOG_STATUS_QUEUE_SHIFT, HUM_WDOG_STATUS_QUEUE_MASK)"
    " | HUM_FIELD(17, HUM_WDOG_STATUS_COUNT_SHIFT, HUM_WDOG_STATUS_COUNT_MASK)": 17 << 16 | 2079,
    "HUM_WDOG_STATUS_LINK_DROP(0) | HUM_WDOG_STATUS_LINK_DROP(3)": 0x9 << 28,
    "HUM_FIELD(512, HUM_REP_LIMIT_XOFF_SHIFT, HUM_REP_LIMIT_XOFF_MASK)"
    " | HUM_FIELD(256, HUM_REP_LIMIT_LOSSY_SHIFT, HUM_REP_LIMIT_LOSSY_MASK)": 512 << 16 | 256,
    "HUM_TX_CLASS_STRICT | HUM_FIELD(3, HUM_TX_CLASS_CAP_SHIFT_SHIFT, HUM_TX_CLASS_CAP_SHIFT_MASK)"
    " | HUM_FIELD(9, HUM_TX_CLASS_WEIGHT_SHIFT, HUM_TX_CLASS_WEIGHT_MASK)": 3 << 16 | 1 << 8 | 9,
    "HUM_FIELD(1, HUM_TX_FUNC_PORT_SHIFT, HUM_TX_FUNC_PORT_MASK)"
    " | HUM_FIELD(144, HUM_TX_FUNC_QUOTA_SHIFT, HUM_TX_FUNC_QUOTA_MASK)": 1 << 24 | 144,
    "HUM_STAT_INDEX": regmap.STAT_INDEX,
    "HUM_STAT(0)": regmap.stat(0),
    "HUM_STAT(8) + 4u": regmap.stat(8) + 4,
    "HUM_STAT(HUM_STAT_TX_PAUSE_TIME) + 4u": regmap.stat(10) + 4,
    "HUM_XOFF_TIME(1, 7)": regmap.xoff_time(1, 7),
    "HUM_PAUSE_TIME(1, 7) + 4u": regmap.pause_time(1, 7) + 4,
    "HUM_PAUSE_TIME(0, 3)": regmap.pause_time(0, 3),
    "HUM_STAT_QUEUE(259, 7, 8)": 2079,
    "HUM_STAT_INDEX_QUEUE_MASK": 0xFFF,
    "HUM_FLR_CTRL": 0x0050,
    "HUM_FLR_STATUS": 0x0054,
    "HUM_FLR_STATUS_BUSY | HUM_FLR_STATUS_DONE | HUM_FLR_STATUS_ANY"
    " | HUM_FIELD(259, HUM_FLR_STATUS_LAST_SHIFT, HUM_FLR_STATUS_LAST_MASK)": 259 << 16 | 7,
    "HUM_FLR_CTRL_START | HUM_FIELD(300, HUM_FLR_CTRL_FUNC_SHIFT, HUM_FLR_CTRL_FUNC_MASK)":
    1 << 31 | 300,
}
# STAT[k] names in the order of the statistics table
CHECKS.update({f"HUM_STAT_{name.upper()}": k for k, name in enumerate(regmap.STAT_COUNTERS)})


def test_header_matches_map():
    cc = shutil.which("cc") or shutil.which("gcc")
    assert cc, "no C compiler to check the register header"
    work = BUILD / "spec" / "regs_header"
    work.mkdir(parents=True, exist_ok=True)
    lines = ['#include <stdio.h>', '#include "hum_regs.h"', "int main(void) {"]
    for expr in CHECKS:
        lines.append(f'  printf("%lu\\n", (unsigned long)({expr}));')
    lines += ["  return 0;", "}"]
    source = work / "regs.c"
    source.write_text("\n".join(lines) + "\n")
    exe = work / "regs"
    subprocess.run([cc, "-std=c99", "-Wall", "-Werror", "-I", str(ROOT / "sw"), str(source),
                    "-o", str(exe)], check=True)
    out = subprocess.run([str(exe)], check=True, capture_output=True, text=True).stdout.split()
    assert len(out) == len(CHECKS)
    for (expr, exp), got in zip(CHECKS.items(), out):
        assert int(got) == exp, f"{expr}: {int(got):#x}, expected {exp:#x}"
