#!/usr/bin/env python3
"""Span check validation cases for the sequencer testbench.

Writes one descriptor per line, each a rule of the span fields on one side
of its boundary, with the committed MF taps it is pushed on and whether the
reference model calls it INVALID:

    <name> <invalid> <taps, 32 hex digits, tap 15 first> <descriptor, 256 hex digits, word 31 first>

Usage: span_cases.py OUT_FILE [--verify]
"""

import argparse
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT))

from dv.model import fields as fd  # noqa: E402

TAPS = [0] * 6 + [12, 40, 40, 12] + [0] * 6


def code(mantissa, exponent, mantissa_bits):
    return (exponent << mantissa_bits) | mantissa


def base_desc(verify):
    """A descriptor that passes every rule, with the span check on."""
    desc = {name: 0 for name in fd.DESC_FIELDS}
    desc.update({"SPACING": 1, "NSEG": 0, "SEG_LEN0": 1024, "WINDOW": 512, "STS_OFFSET": 100,
                 "MF_SHIFT": 4, "FP_SHIFT": 4, "NF_LOG2": 5, "PLACE_LAG": 100, "THR_FACTOR": 0xC0,
                 "PRE_OFFSET": 12, "EARLY_SPAN": 4, "EARLY_EN": 1, "TAG": 0,
                 "SPAN_EN": 1, "CHK_SPAN": 4, "PRE_SPAN": 10, "PRE_SCALE": 4,
                 "UEX_REL": 8, "UEX_GAIN": 16, "UEX_THR": code(100, 5, 11),
                 "EXPL_0": code(3, 2, 11), "EXPL_PRE": code(5, 1, 11),
                 "COH_MIN": code(9, 3, 7)})
    if not verify:
        desc.update({"ALIAS_DEPTH": 4, "SLF_FRAC": 12, "NARROW_MIN": code(25, 2, 7),
                     "NARROW_FRAC": 6})
    desc.update({"SEED": 0, "EARLIEST": 0, "SNAP_ADDR": 0, "MET_ADDR": 0})
    return desc


def rule_cases(verify):
    """Pairs of a name and the field changes of one case."""
    cases = [
        ("base", {}),
        ("chk_span_4", {"CHK_SPAN": 4}),
        ("chk_span_5", {"CHK_SPAN": 5}),
        ("chk_span_7", {"CHK_SPAN": 7}),
        ("pre_span_10", {"PRE_SPAN": 10, "PRE_OFFSET": 40}),
        ("pre_span_11", {"PRE_SPAN": 11, "PRE_OFFSET": 40}),
        ("pre_span_15", {"PRE_SPAN": 15, "PRE_OFFSET": 63}),
        ("pre_span_at_offset", {"PRE_SPAN": 7, "PRE_OFFSET": 7, "EARLY_SPAN": 0,
                                "PLACE_LAG": 7}),
        ("pre_span_past_offset", {"PRE_SPAN": 8, "PRE_OFFSET": 7, "EARLY_SPAN": 0,
                                  "PLACE_LAG": 7}),
        ("pre_span_0_offset_0", {"PRE_SPAN": 0, "PRE_OFFSET": 0, "EARLY_SPAN": 0}),
        ("uex_thr_0", {"UEX_THR": 0}),
        ("uex_thr_1", {"UEX_THR": 1}),
        ("pre_scale_0", {"PRE_SCALE": 0}),
        ("pre_scale_1", {"PRE_SCALE": 1}),
        ("pre_scale_0_no_pre", {"PRE_SCALE": 0, "PRE_SPAN": 0}),
        ("narrow_frac_without_min", {"NARROW_FRAC": 1, "NARROW_MIN": 0}),
        ("narrow_frac_with_min", {"NARROW_FRAC": 1, "NARROW_MIN": 1}),
        ("narrow_min_without_frac", {"NARROW_FRAC": 0, "NARROW_MIN": 1}),
        ("span_off_every_field_bad", {"SPAN_EN": 0, "CHK_SPAN": 7, "PRE_SPAN": 15,
                                      "UEX_THR": 0, "ALIAS_DEPTH": 15, "SLF_FRAC": 15,
                                      "COH_MIN": 0xFFF, "NARROW_FRAC": 15, "NARROW_MIN": 0,
                                      "EXPL_3": 0xFFFF}),
    ]

    # Exponent limits of the coded energies
    for name in ("EXPL_0", "EXPL_1", "EXPL_2", "EXPL_3", "EXPL_4", "EXPL_PRE", "UEX_THR"):
        for exponent in (21, 22, 31):
            cases.append(("%s_exp_%d" % (name.lower(), exponent),
                          {name: code(0x7FF, exponent, 11)}))
    for name in ("COH_MIN", "NARROW_MIN"):
        for exponent in (24, 25, 31):
            cases.append(("%s_exp_%d" % (name.lower(), exponent),
                          {name: code(0x7F, exponent, 7)}))

    if verify:
        cases += [
            ("verify_alias_depth_1", {"ALIAS_DEPTH": 1}),
            ("verify_slf_frac_1", {"SLF_FRAC": 1}),
            ("verify_coh_min_0", {"COH_MIN": 0}),
            ("verify_coh_min_1", {"COH_MIN": 1}),
            ("verify_narrow_frac_1", {"NARROW_FRAC": 1, "NARROW_MIN": 1}),
            ("verify_short", {"SEG_LEN0": 64}),
            ("verify_thr_factor_0", {"THR_FACTOR": 0}),
        ]
    else:
        cases += [
            ("thr_factor_0", {"THR_FACTOR": 0}),
            ("thr_factor_15", {"THR_FACTOR": 15}),
            ("thr_factor_16", {"THR_FACTOR": 16}),
            ("depth_8", {"ALIAS_DEPTH": 8}),
            ("depth_9", {"ALIAS_DEPTH": 9}),
            ("depth_15", {"ALIAS_DEPTH": 15}),
            ("depth_0_n64", {"ALIAS_DEPTH": 0, "SEG_LEN0": 64}),
            ("depth_4_n64", {"ALIAS_DEPTH": 4, "SEG_LEN0": 64}),
            ("depth_5_n64", {"ALIAS_DEPTH": 5, "SEG_LEN0": 64}),
            ("depth_4_n79", {"ALIAS_DEPTH": 4, "SEG_LEN0": 79}),
            ("depth_5_n79", {"ALIAS_DEPTH": 5, "SEG_LEN0": 79}),
            ("depth_5_n80", {"ALIAS_DEPTH": 5, "SEG_LEN0": 80}),
            ("depth_7_n127", {"ALIAS_DEPTH": 7, "SEG_LEN0": 127}),
            ("depth_8_n127", {"ALIAS_DEPTH": 8, "SEG_LEN0": 127}),
            ("depth_8_n128", {"ALIAS_DEPTH": 8, "SEG_LEN0": 128}),
            ("depth_8_two_segments", {"ALIAS_DEPTH": 8, "NSEG": 1, "SEG_LEN0": 64,
                                      "SEG_LEN1": 64}),
            ("depth_8_three_of_four", {"ALIAS_DEPTH": 8, "NSEG": 2, "SEG_LEN0": 64,
                                       "SEG_LEN1": 64, "SEG_LEN2": 64, "SEG_LEN3": 5}),
            ("depth_5_n64_unused_long", {"ALIAS_DEPTH": 5, "SEG_LEN0": 64, "SEG_LEN1": 4096,
                                         "SEG_LEN2": 4096, "SEG_LEN3": 4096}),
            ("depth_8_placed_n127", {"ALIAS_DEPTH": 8, "NSEG": 1, "PLACE": 1,
                                     "SEG_LEN0": 4096, "SEG_LEN1": 127}),
            ("depth_8_placed_n128", {"ALIAS_DEPTH": 8, "NSEG": 1, "PLACE": 1,
                                     "SEG_LEN0": 4096, "SEG_LEN1": 128}),
            ("depth_5_placed_n64", {"ALIAS_DEPTH": 5, "NSEG": 1, "PLACE": 1,
                                    "SEG_LEN0": 4096, "SEG_LEN1": 64}),
            ("depth_8_placed_three", {"ALIAS_DEPTH": 8, "NSEG": 2, "PLACE": 1,
                                      "SEG_LEN0": 4096, "SEG_LEN1": 64, "SEG_LEN2": 64}),
            ("depth_5_placed_two_of_three", {"ALIAS_DEPTH": 5, "NSEG": 1, "PLACE": 1,
                                             "SEG_LEN0": 4096, "SEG_LEN1": 64,
                                             "SEG_LEN2": 4096}),
            ("depth_8_placed_four", {"ALIAS_DEPTH": 8, "NSEG": 3, "PLACE": 1,
                                     "SEG_LEN0": 4096, "SEG_LEN1": 64, "SEG_LEN2": 64,
                                     "SEG_LEN3": 64}),
            ("depth_8_longest", {"ALIAS_DEPTH": 8, "NSEG": 3, "SEG_LEN0": 4096,
                                 "SEG_LEN1": 4096, "SEG_LEN2": 4096, "SEG_LEN3": 4096}),
        ]
    return cases


def tap_cases():
    """Pairs of a name and the committed taps of one case."""
    cases = []
    for tap in (0, 5, 6, 9, 10, 15):
        for value in (1, 0xFF):
            taps = list(TAPS)
            taps[tap] = value
            cases.append(("tap_%d_%02x" % (tap, value), taps))
    cases.append(("taps_zero", [0] * 16))
    return cases


def pack(desc):
    words = fd.pack_desc(desc)
    return "".join("%08x" % words[31 - k] for k in range(32))


def pack_taps(taps):
    return "".join("%02x" % (taps[15 - k] & 0xFF) for k in range(16))


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("out")
    parser.add_argument("--verify", action="store_true")
    args = parser.parse_args()

    base = base_desc(args.verify)
    if not fd.validate(base, args.verify, TAPS):
        sys.exit("span_cases: the base descriptor is not valid")

    lines = []
    for name, change in rule_cases(args.verify):
        desc = dict(base, **change)
        lines.append((name, not fd.validate(desc, args.verify, TAPS), TAPS, desc))
    for name, taps in tap_cases():
        lines.append((name, not fd.validate(base, args.verify, taps), taps, base))
        off = dict(base, SPAN_EN=0)
        lines.append((name + "_span_off", not fd.validate(off, args.verify, taps), taps, off))

    invalid = sum(1 for line in lines if line[1])
    Path(args.out).parent.mkdir(parents=True, exist_ok=True)
    with open(args.out, "w") as out:
        for index, (name, bad, taps, desc) in enumerate(lines):
            desc = dict(desc, TAG=0xC000 + index)
            out.write("%s %d %s %s\n" % (name, int(bad), pack_taps(taps), pack(desc)))
    print("span_cases: %d cases (%d INVALID) for the %s build in %s"
          % (len(lines), invalid, "verify" if args.verify else "inline", args.out))


if __name__ == "__main__":
    main()
