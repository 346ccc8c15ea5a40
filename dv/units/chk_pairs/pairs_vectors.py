#!/usr/bin/env python3
"""Write polarity sum test vectors, with expected sums from the reference model.

Positions come from the model's pulse schedule, polarities from a seeded
generator, and the expected pair and correlation sums from alias_pairs and
sequence_correlation, laid out as the unit's read port addresses them.

Usage: pairs_vectors.py CASE OUT_FILE [--seed N]
"""

import argparse
import random
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT))

from dv.model import core  # noqa: E402
from dv.model import fields as fd  # noqa: E402

DEPTH_MAX = 8
REACH = 2 * DEPTH_MAX
SLOTS = 2 * DEPTH_MAX
ENTRIES = 256
CORR_BASE = 192
SUM_MASK = 0xFFFF
DRIFT_MAX = 42950
CASES = ("random", "gap", "slip", "short", "full", "back", "reset")


def pair_address(a, b):
    """Read address of the pair sum of slots a <= b."""
    return a * SLOTS - a * (a - 1) // 2 + b - a


def slot(offset):
    """Slot of an offset, -8 to -1 then 1 to 8."""
    return offset + DEPTH_MAX if offset < 0 else offset + DEPTH_MAX - 1


def expected_table(pos, pol, checked, period, depth):
    """Every read address's value, zero where no sum is kept."""
    table = [0] * ENTRIES
    pairs = core.alias_pairs(pos, pol, checked, period, depth)
    corr = core.sequence_correlation(pos, pol, checked, period, 2 * depth)
    offsets = core.alias_offsets(depth)
    for j, m_j in enumerate(offsets):
        for k, m_k in enumerate(offsets):
            if j <= k:
                table[pair_address(slot(m_j), slot(m_k))] = int(pairs[j, k])
    for index, value in enumerate(corr):
        table[CORR_BASE + REACH + index - 2 * depth] = int(value)
    return table


def schedule(spacing, lengths, gaps, drift, offset=0):
    """Positions and segments of the model's pulse schedule."""
    desc = {"SPACING": spacing, "NSEG": len(lengths) - 1, "DRIFT": drift, "STS_OFFSET": offset}
    for index in range(4):
        desc["SEG_LEN%d" % index] = lengths[index] if index < len(lengths) else 0
    for index in range(3):
        desc["GAP%d" % index] = gaps[index] if index < len(gaps) else 0
    pos, _, segment = core.pulse_positions(desc)
    return pos, segment


def irregular_steps(pos, period):
    """Steps between neighbours that are not one period, at slips and gaps."""
    return int(np.count_nonzero(np.diff(pos) != period))


class Writer:
    def __init__(self, rng):
        self.rng = rng
        self.lines = []
        self.jobs = 0

    def job(self, label, depth, spacing, pos, pol, checked, stop="done", stop_at=None):
        period = fd.spacing_samples({"SPACING": spacing})
        count = len(pos)
        stop_at = count if stop_at is None else stop_at
        self.lines.append("job %s %d %d %d %s %d" % (label, depth, spacing, count, stop, stop_at))
        for p, s, c in zip(pos, pol, checked):
            self.lines.append("p %x %d %d" % (int(p), int(s < 0), int(c)))
        if stop == "done":
            table = expected_table(pos, pol, checked, period, depth)
            self.lines.append("exp " + " ".join("%04x" % (v & SUM_MASK) for v in table))
            n = table[CORR_BASE + REACH]
            print("pairs_vectors: %s, D %d, %d pulses, N %d, %d steps off the period, C(1) %d"
                  % (label, depth, count, n, irregular_steps(pos, period),
                     table[CORR_BASE + REACH + 1]), flush=True)
        else:
            print("pairs_vectors: %s, D %d, %d pulses, %s after %d" % (label, depth, count, stop,
                                                                      stop_at), flush=True)
        self.jobs += 1

    def random_polarities(self, count):
        return np.array([self.rng.choice((1, -1)) for _ in range(count)], dtype=np.int64)

    def random_job(self, label, depth, max_len=400, nseg=None, place=None, stop="done",
                   stop_at=None):
        rng = self.rng
        spacing = rng.randrange(3)
        nseg = rng.randint(1, 4) if nseg is None else nseg
        lengths = [rng.randint(64, max_len) for _ in range(nseg)]
        gaps = [rng.choice((0, 1, 2, rng.randint(3, 400))) for _ in range(nseg - 1)]
        drift = rng.randint(-DRIFT_MAX, DRIFT_MAX)
        pos, segment = schedule(spacing, lengths, gaps, drift, rng.randint(0, 50))
        place = rng.random() < 0.5 if place is None else place
        checked = (segment != 0) if place and nseg > 1 else np.ones(len(pos), dtype=bool)
        pol = self.random_polarities(len(pos))
        if stop_at == "middle":
            stop_at = rng.randint(1, len(pos) - 1)
        self.job(label, depth, spacing, pos, pol, checked, stop, stop_at)


def case_random(out):
    for depth in (0, 1, 4, 8):
        for turn in range(2):
            out.random_job("random_d%d_%d" % (depth, turn), depth)


def case_gap(out):
    # Abutting segments pair up across the boundary, short gaps do not
    for spacing, depth, gaps in ((0, 8, [0, 1, 37]), (2, 2, [5, 0, 2]), (1, 4, [3, 3, 3])):
        pos, segment = schedule(spacing, [100, 64, 90, 70], gaps, 0)
        checked = np.ones(len(pos), dtype=bool)
        out.job("gap_s%d_d%d" % (spacing, depth), depth, spacing, pos,
                out.random_polarities(len(pos)), checked)
        checked = segment != 0
        out.job("gap_place_s%d_d%d" % (spacing, depth), depth, spacing, pos,
                out.random_polarities(len(pos)), checked)


def case_slip(out):
    # The large drifts lie far beyond the specification's limit, to put a
    # slip every few dozen pulses in a short job
    for drift in (1 << 21, -(1 << 21), 1 << 23):
        pos, _ = schedule(0, [300, 200], [7], drift)
        out.job("slip_%d" % drift, 8, 0, pos, out.random_polarities(len(pos)),
                np.ones(len(pos), dtype=bool))
    for drift in (DRIFT_MAX, -DRIFT_MAX):
        pos, _ = schedule(0, [4096], [], drift)
        out.job("slip_limit_%d" % drift, 8, 0, pos, out.random_polarities(len(pos)),
                np.ones(len(pos), dtype=bool))

    # A step one sample long followed by one a sample short leaves the pulses
    # around both exactly placed again
    period = 8
    steps = [period] * 120
    steps[40] += 1
    steps[45] -= 1
    steps[80] += 2
    steps[81] -= 2
    pos = np.cumsum([3] + steps).astype(np.int64)
    out.job("slip_cancel", 8, 0, pos, out.random_polarities(len(pos)),
            np.ones(len(pos), dtype=bool))


def case_short(out):
    for spacing in range(3):
        pos, _ = schedule(spacing, [64], [], out.rng.randint(-DRIFT_MAX, DRIFT_MAX))
        out.job("short_s%d" % spacing, 8, spacing, pos, out.random_polarities(len(pos)),
                np.ones(len(pos), dtype=bool))
    pos, segment = schedule(0, [64, 64], [9], 0)
    out.job("short_place", 8, 0, pos, out.random_polarities(len(pos)), segment != 0)


def case_full(out):
    pos, _ = schedule(0, [4096] * 4, [0, 3, 300], DRIFT_MAX)
    checked = np.ones(len(pos), dtype=bool)
    out.job("full_random", 8, 0, pos, out.random_polarities(len(pos)), checked)

    # Equal polarities drive the sums towards +N, alternate ones drive the odd
    # offsets towards -N
    pos, _ = schedule(0, [4096] * 4, [0, 0, 0], 0)
    out.job("full_equal", 8, 0, pos, np.ones(len(pos), dtype=np.int64), checked)
    alternate = np.array([1 - 2 * (p & 1) for p in range(len(pos))], dtype=np.int64)
    out.job("full_alternate", 8, 0, pos, alternate, checked)


def case_back(out):
    out.random_job("back_0", 8, max_len=120)
    out.random_job("back_1", 4, max_len=120, stop="end", stop_at="middle")
    out.random_job("back_2", 8, max_len=120)
    out.random_job("back_3", 8, max_len=120, stop="end")
    out.random_job("back_4", 1, max_len=120)
    out.random_job("back_5", 8, max_len=120, stop="end", stop_at=5)
    out.random_job("back_6", 0, max_len=120)
    out.random_job("back_7", 8, max_len=120)


def case_reset(out):
    out.random_job("reset_0", 8, max_len=200, stop="reset", stop_at="middle")
    out.random_job("reset_1", 8, max_len=200)
    out.random_job("reset_2", 4, max_len=200, stop="reset")
    out.random_job("reset_3", 8, max_len=200)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("case", choices=CASES)
    parser.add_argument("out")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    out = Writer(random.Random("%s-%d" % (args.case, args.seed)))
    globals()["case_" + args.case](out)
    path = Path(args.out)
    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_text("\n".join(out.lines + ["end %d" % out.jobs]) + "\n")
    print("pairs_vectors: wrote %d jobs to %s" % (out.jobs, path), flush=True)


if __name__ == "__main__":
    main()
