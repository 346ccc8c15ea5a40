#!/usr/bin/env python3
"""Register header against the shared RTL definitions."""

import os
import re
import subprocess
import sys
import tempfile

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
DEFS = os.path.join(ROOT, "rtl", "include", "mrm_defs.vh")
HEADER_DIR = os.path.join(ROOT, "sw")

# RTL name -> C expression giving the same number
REGISTERS = {
    "MRM_A_ID": "MRM_ID", "MRM_A_CONFIG": "MRM_CONFIG", "MRM_A_CTRL": "MRM_CTRL",
    "MRM_A_STATUS": "MRM_STATUS", "MRM_A_IRQ_STATUS": "MRM_IRQ_STATUS",
    "MRM_A_IRQ_ENABLE": "MRM_IRQ_ENABLE", "MRM_A_DMA_ERR": "MRM_DMA_ERR_INFO",
    "MRM_A_CNT_FRAMES": "MRM_CNT_FRAMES", "MRM_A_CNT_IGNORED": "MRM_CNT_IGNORED",
    "MRM_A_CNT_IN_JOB": "MRM_CNT_IN_JOB", "MRM_A_CNT_MISSED": "MRM_CNT_MISSED",
    "MRM_A_CNT_RECORDS": "MRM_CNT_RECORDS", "MRM_A_CNT_SAT": "MRM_CNT_SAT",
    "MRM_A_DESC_PUSH": "MRM_DESC_PUSH", "MRM_A_QUEUE": "MRM_QUEUE",
    "MRM_A_DESC0": "MRM_DESC(0)", "MRM_A_RING_BASE_LO": "MRM_RING_BASE_LO",
    "MRM_A_RING_BASE_HI": "MRM_RING_BASE_HI", "MRM_A_RING_SIZE": "MRM_RING_SIZE",
    "MRM_A_RING_WR": "MRM_RING_WR", "MRM_A_RING_RD": "MRM_RING_RD",
    "MRM_A_MF_TAP0": "MRM_MF_TAP(0)", "MRM_A_MF_COMMIT": "MRM_MF_COMMIT",
    "MRM_A_FP_TPL0": "MRM_FP_TPL0(0)", "MRM_A_FP_TPL1": "MRM_FP_TPL1(0)",
    "MRM_A_FP_COMMIT": "MRM_FP_COMMIT", "MRM_A_KEY_STAGE0": "MRM_KEY_STAGE(0)",
    "MRM_A_KEY_CMD": "MRM_KEY_CMD", "MRM_A_KEY_STATUS": "MRM_KEY_STATUS",
    "MRM_ID_VALUE": "MRM_ID_VALUE",
}

# Descriptor field LSBs in the packed descriptor -> header field
FIELDS = [
    "SPACING", "NSEG", "SLOT", "PLACE", "SNAP_EN", "MET_EN", "DC_EN", "EARLY_EN", "DC_LOG2",
    "MF_SHIFT", "FP_SHIFT", "NF_LOG2", "WINDOW", "STS_OFFSET", "SEG_LEN0", "SEG_LEN1",
    "SEG_LEN2", "SEG_LEN3", "GAP0", "GAP1", "GAP2", "TAG", "DRIFT", "NCO_INC", "NCO_PHASE0",
    "THR_FACTOR", "SB_SPAN", "THR_MIN", "PLACE_LAG", "PRE_OFFSET", "EARLY_SPAN", "OVR_THR",
    "OVR_MAX", "COH_THR", "PHA_TOL", "PHA_MIN", "E_FLOOR", "DISP_HI", "DISP_LO", "DISP_MAX",
    "EARLY_THR", "E_NOISE",
]
RENAMED = {"SEED": "SEED0", "EARLIEST": "EARLIEST_LO", "SNAP_ADDR": "SNAP_ADDR_LO",
           "MET_ADDR": "MET_ADDR_LO"}


def rtl_values():
    """Integer localparams of the shared definitions."""
    values = {}
    pattern = re.compile(r"localparam\s+(?:integer|\[[^\]]*\])\s+(\w+)\s*=\s*([^;]+);")
    with open(DEFS, encoding="utf-8") as handle:
        for match in pattern.finditer(handle.read()):
            text = match.group(2).strip().replace("_", "")
            sized = re.fullmatch(r"\d+'([hd])([0-9a-fA-F]+)", text)
            if sized:
                values[match.group(1)] = int(sized.group(2), 16 if sized.group(1) == "h" else 10)
            elif text.isdigit():
                values[match.group(1)] = int(text)
    return values


def main():
    values = rtl_values()
    checks = []
    for rtl_name, c_expr in REGISTERS.items():
        checks.append((rtl_name, f"(unsigned long)({c_expr})", values[rtl_name]))
    for name in FIELDS + list(RENAMED):
        lsb = values[f"MRM_D_{name}_LSB"]
        c_name = "MRM_D_" + RENAMED.get(name, name)
        expr = f"(unsigned long)(MRM_D_WORD({c_name}) * 32u + MRM_D_SHIFT({c_name}))"
        checks.append((f"MRM_D_{name}_LSB", expr, lsb))
        width = values.get(f"MRM_D_{name}_W")
        if width is not None and width <= 32:
            checks.append((f"MRM_D_{name}_W", f"(unsigned long)MRM_D_WIDTH({c_name})", width))
    for code in ["OK", "INVALID", "KEY", "ZEROIZED", "SAMPLE_GAP", "OVERRUN", "NO_PATH", "ABORTED"]:
        checks.append((f"MRM_ST_{code}", f"(unsigned long)MRM_ST_{code}", values[f"MRM_ST_{code}"]))

    lines = ['#include <stdio.h>', '#include "mrm_regs.h"', "int main(void) {"]
    for _, expr, _ in checks:
        lines.append(f'  printf("%lu\\n", {expr});')
    lines.append("  return 0;\n}")
    with tempfile.TemporaryDirectory() as work:
        source = os.path.join(work, "check.c")
        binary = os.path.join(work, "check")
        with open(source, "w", encoding="utf-8") as handle:
            handle.write("\n".join(lines))
        print("check_header: compiling the header")
        subprocess.run(["cc", "-std=c99", "-Wall", "-Wextra", "-Werror", "-I", HEADER_DIR, source,
                        "-o", binary], check=True)
        output = subprocess.run([binary], check=True, capture_output=True, text=True).stdout.split()

    failures = 0
    for (name, _, want), got in zip(checks, output):
        if int(got) != want:
            print(f"check_header: {name} is {got} in the header and {want} in the RTL")
            failures += 1
    print(f"check_header: {len(checks)} values compared, {failures} differ")
    print("TEST PASSED" if failures == 0 and len(output) == len(checks) else "TEST FAILED")
    return 0 if failures == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
