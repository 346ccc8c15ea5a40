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
    "EARLY_THR", "E_NOISE", "NARROW_MIN", "NARROW_FRAC", "SPAN_EN", "CHK_SPAN", "ALIAS_DEPTH",
    "PRE_SPAN", "PRE_SCALE", "UEX_REL", "UEX_GAIN", "UEX_THR", "COH_MIN", "SLF_FRAC", "EXPL_PRE",
]
RENAMED = {"SEED": "SEED0", "EARLIEST": "EARLIEST_LO", "SNAP_ADDR": "SNAP_ADDR_LO",
           "MET_ADDR": "MET_ADDR_LO", "EXPL0": "EXPL_0"}

# Fields that the RTL places as a run of equal fields after a first one:
# header field -> (first field's LSB, shared width, index in the run)
RUNS = {f"EXPL_{index}": ("MRM_D_EXPL0_LSB", "MRM_D_EXPL_W", index) for index in range(1, 5)}
SHARED_WIDTHS = {"EXPL0": "MRM_D_EXPL_W", "EXPL_PRE": "MRM_D_EXPL_W"}

REASONS = ["COHERENCE", "PHASE", "DISPERSION", "EARLY", "OVER_ENERGY", "OUTSIDE", "NO_PATH",
           "SPAN", "PRE", "WEAK"]

# Record macro -> (RTL LSB, RTL width of an unsigned field or None)
RECORD = {
    "SEQ": ("MRM_R_SEQ_LSB", "MRM_SEQ_W"),
    "STATUS": ("MRM_R_STATUS_LSB", "MRM_STATUS_W"),
    "PASS": ("MRM_R_PASS_LSB", None),
    "REASON": ("MRM_R_REASON_LSB", "MRM_REASON_W"),
    "TAG": ("MRM_R_TAG_LSB", "MRM_D_TAG_W"),
    "FRAME_TS": ("MRM_R_FRAME_TS_LSB", "MRM_TS_W"),
    "STROBES": ("MRM_R_STROBES_LSB", "MRM_STROBES_W"),
    "TS_Q6": ("MRM_R_TS_Q6_LSB", None),
    "FP_Q6": ("MRM_R_FP_Q6_LSB", None),
    "RESID_Q6": ("MRM_R_RESID_Q6_LSB", None),
    "PEAK_LAG": ("MRM_R_PEAK_LAG_LSB", None),
    "FLOOR": ("MRM_R_FLOOR_LSB", "MRM_ENERGY_W"),
    "THRESHOLD": ("MRM_R_THRESHOLD_LSB", "MRM_ENERGY_W"),
    "E_FP": ("MRM_R_E_FP_LSB", "MRM_ENERGY_W"),
    "EARLY": ("MRM_R_EARLY_SUM_LSB", "MRM_ENERGY_W"),
    "N": ("MRM_R_N_CHECKED_LSB", "MRM_CHECKED_W"),
    "AGREE": ("MRM_R_AGREE_LSB", "MRM_TALLY_W"),
    "DISP_CNT": ("MRM_R_DISP_CNT_LSB", "MRM_TALLY_W"),
    "OVR_CNT": ("MRM_R_OVR_CNT_LSB", "MRM_CHECKED_W"),
    "SAT_CNT": ("MRM_R_SAT_CNT_LSB", "MRM_SAT_CNT_W"),
    "T_I": ("MRM_R_T_I_LSB", None),
    "T_Q": ("MRM_R_T_Q_LSB", None),
}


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
        width_name = SHARED_WIDTHS.get(name, f"MRM_D_{name}_W")
        width = values.get(width_name)
        if width is not None and width <= 32:
            checks.append((width_name, f"(unsigned long)MRM_D_WIDTH({c_name})", width))
    for name, (first, width_name, index) in RUNS.items():
        width = values[width_name]
        c_name = "MRM_D_" + name
        expr = f"(unsigned long)(MRM_D_WORD({c_name}) * 32u + MRM_D_SHIFT({c_name}))"
        checks.append((f"{first} + {index} * {width_name}", expr, values[first] + index * width))
        checks.append((width_name, f"(unsigned long)MRM_D_WIDTH({c_name})", width))
    for code in ["OK", "INVALID", "KEY", "ZEROIZED", "SAMPLE_GAP", "OVERRUN", "NO_PATH", "ABORTED"]:
        checks.append((f"MRM_ST_{code}", f"(unsigned long)MRM_ST_{code}", values[f"MRM_ST_{code}"]))
    for reason in REASONS:
        checks.append((f"1 << MRM_RSN_{reason}", f"(unsigned long)MRM_RSN_{reason}",
                       1 << values[f"MRM_RSN_{reason}"]))

    # Read each record field from a record with only its LSB set, and the
    # unsigned fields also from a record of all ones
    setup = ["  struct mrm_record ones;", "  struct mrm_record bit;", "  unsigned k;",
             "  for (k = 0; k < 8u; k++) ones.beat[k] = ~0ull;"]
    for name, (lsb_name, width_name) in RECORD.items():
        lsb = values[lsb_name]
        expr = f"(record_bit(&bit, {lsb}u), (unsigned long)MRM_REC_{name}(&bit))"
        checks.append((f"MRM_REC_{name} at {lsb_name}", expr, 1))
        if width_name is not None:
            checks.append((f"MRM_REC_{name} width {width_name}",
                           f"(unsigned long)(MRM_REC_{name}(&ones))", (1 << values[width_name]) - 1))

    lines = ['#include <stdio.h>', '#include "mrm_regs.h"',
             "static void record_bit(struct mrm_record *r, unsigned lsb) {",
             "  unsigned k;",
             "  for (k = 0; k < 8u; k++) r->beat[k] = 0;",
             "  r->beat[lsb / 64u] = 1ull << (lsb % 64u);",
             "}",
             "int main(void) {"]
    lines += setup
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
    passed = failures == 0 and len(output) == len(checks)
    print("TEST PASSED" if passed else "TEST FAILED")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
