#!/usr/bin/env python3
"""Write alias engine test vectors, with expected results from the reference model.

Each job gives the engine's job values, C(d) and the pair sums R as the
polarity sums unit lays them out, then the class amplitudes of every tested
lag. The expected ALIAS, slope and centre energy come from remove_sidelobes,
class_alias, per_pulse and recip_field, or from inline_alias for jobs built
from a CIR and a real polarity sequence.

Usage: alias_vectors.py CASE OUT_FILE [--seed N]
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
PAIRS = SLOTS * (SLOTS + 1) // 2
AMP_LIMIT = 1 << 17
TAIL_W = 42
SLOPE_RAW_W = 38
ALIAS_W = 80
SLOPE_W = 58
CENTRE_W = 56
PULSES_MAX = 16384
CASES = ("random", "edges", "clamp", "real", "timing", "stall", "abort", "back", "reset", "small")


def pair_address(a, b):
    """Address of the pair sum of slots a <= b."""
    return a * SLOTS - a * (a - 1) // 2 + b - a


def slot(offset):
    """Slot of an offset, -8 to -1 then 1 to 8."""
    return offset + DEPTH_MAX if offset < 0 else offset + DEPTH_MAX - 1


def fits(value, bits):
    return -(1 << (bits - 1)) <= value < (1 << (bits - 1))


def hex_field(value, bits):
    return "%x" % (value & ((1 << bits) - 1))


class Job:
    """One job: its values, its sums and its lags with expected results."""

    def __init__(self, depth, count, fp_shift, corr, pairs, recip=None):
        self.depth = depth
        self.count = count
        self.fp_shift = fp_shift
        self.recip = core.recip_field(count) if recip is None else recip
        self.corr = corr
        self.pairs = pairs
        self.lags = []
        self.stall = 0
        self.abort_beat = -1
        self.reset_beat = -1
        self.gap = 0
        self.measure = 0

    def model_corr(self):
        """C(d) for d = -2 D to 2 D with C(0) = N, as the model takes it."""
        reach = 2 * self.depth
        out = np.array([self.corr[d + REACH] for d in range(-reach, reach + 1)], dtype=np.int64)
        out[reach] = self.count
        return out

    def model_pairs(self):
        """R over the offsets of alias_offsets."""
        offsets = core.alias_offsets(self.depth)
        size = len(offsets)
        out = np.zeros((size, size), dtype=np.int64)
        for j, m_j in enumerate(offsets):
            for k, m_k in enumerate(offsets):
                a, b = sorted((slot(m_j), slot(m_k)))
                out[j, k] = self.pairs[pair_address(a, b)]
        return out

    def add_lag(self, x_i, x_q, inside, tail, slope, expected=None):
        """A lag with its expected results, from remove_sidelobes and class_alias
        unless inline_alias gave them."""
        shift = self.fp_shift
        corr = self.model_corr()
        h_i, h_q = core.remove_sidelobes(np.array(x_i, dtype=np.int64),
                                         np.array(x_q, dtype=np.int64),
                                         np.array(inside, dtype=bool), corr, self.recip, True)
        alias = core.class_alias(h_i, h_q, self.model_pairs(), corr, self.recip)
        alias += self.count * tail
        centre = (int(h_i[self.depth]) ** 2 + int(h_q[self.depth]) ** 2) << (2 * shift)
        if expected is not None:
            model_alias, model_centre = expected
            if model_alias != alias << (2 * shift):
                raise SystemExit("inline_alias and class_alias disagree")
            if model_centre is not None and model_centre != centre:
                raise SystemExit("inline_alias and remove_sidelobes disagree on the centre")
        scaled = alias << (2 * shift)
        slope_scaled = slope << (2 * shift)
        wide = not (fits(scaled, ALIAS_W) and slope_scaled < (1 << SLOPE_W)
                    and centre < (1 << CENTRE_W))
        self.lags.append({"x_i": list(x_i), "x_q": list(x_q), "inside": list(inside),
                          "tail": tail, "slope": slope, "alias": scaled,
                          "slope_out": slope_scaled, "centre": centre, "wide": int(wide)})

    def write(self, out):
        length_bits = int(self.count).bit_length()
        out.write("J %d %d %d %d %d %d %d %d %d %d %d\n" % (
            self.depth, self.count, self.recip, length_bits, self.fp_shift, len(self.lags),
            self.stall, self.abort_beat, self.reset_beat, self.gap, self.measure))
        out.write("C %s\n" % " ".join(hex_field(int(v), 16) for v in self.corr))
        out.write("R %s\n" % " ".join(hex_field(int(v), 16) for v in self.pairs))
        for index, lag in enumerate(self.lags):
            end = int(index == len(self.lags) - 1)
            out.write("L %s %s %d\n" % (hex_field(lag["tail"], TAIL_W),
                                        hex_field(lag["slope"], SLOPE_RAW_W), end))
            for x_i, x_q, inside in zip(lag["x_i"], lag["x_q"], lag["inside"]):
                out.write("B %d %s %s\n" % (int(inside), hex_field(int(x_i), 18),
                                            hex_field(int(x_q), 18)))
            out.write("E %s %s %s %d\n" % (hex_field(lag["alias"], ALIAS_W),
                                           hex_field(lag["slope_out"], SLOPE_W),
                                           hex_field(lag["centre"], CENTRE_W), lag["wide"]))


def random_sums(rng, depth, count, scale=1.0):
    """Random C(d) and R within +-N, zero past the depth as the sums unit leaves them."""
    limit = max(1, int(count * scale))
    corr = [0] * (2 * REACH + 1)
    for d in range(-2 * depth, 2 * depth + 1):
        corr[d + REACH] = rng.randint(-limit, limit)
    corr[REACH] = count
    pairs = [0] * PAIRS
    offsets = core.alias_offsets(depth)
    for j, m_j in enumerate(offsets):
        for m_k in offsets[j:]:
            a, b = sorted((slot(m_j), slot(m_k)))
            pairs[pair_address(a, b)] = count if m_j == m_k else rng.randint(-limit, limit)
    return corr, pairs


def random_amplitude(rng, clamp=False):
    if clamp:
        return rng.choice((-AMP_LIMIT, AMP_LIMIT - 1, -AMP_LIMIT + 1, AMP_LIMIT - 2))
    if rng.random() < 0.2:
        return rng.randint(-AMP_LIMIT, AMP_LIMIT - 1)
    return int(rng.gauss(0, 3000))


def random_inside(rng, depth, edge):
    """Inside mask of one lag, a window edge cutting off either end when edge is set.

    One edge lag in four gets an arbitrary mask instead, which no window
    gives but the engine must still follow.
    """
    size = 2 * depth + 1
    inside = [True] * size
    if edge and rng.random() < 0.25:
        inside = [rng.random() < 0.5 for _ in range(size)]
    elif edge:
        cut = rng.randint(0, depth + 1)
        if rng.random() < 0.5:
            inside[:cut] = [False] * cut
        else:
            inside[size - cut:] = [False] * cut
    return inside


def random_lag(rng, job, edge, clamp=False):
    size = 2 * job.depth + 1
    inside = random_inside(rng, job.depth, edge)
    x_i = [random_amplitude(rng, clamp) if v else 0 for v in inside]
    x_q = [random_amplitude(rng, clamp) if v else 0 for v in inside]
    tail = rng.choice((0, rng.getrandbits(20), rng.getrandbits(TAIL_W) if clamp else 0))
    slope = rng.choice((0, rng.getrandbits(24), (1 << SLOPE_RAW_W) - 1 if clamp else 1))
    assert len(x_i) == size
    job.add_lag(x_i, x_q, inside, tail, slope)


def random_count(rng, depth, small=False):
    if small:
        return rng.randint(1, 64)
    low = max(1, 16 * depth)
    return rng.choice((rng.randint(low, 1024), rng.randint(low, PULSES_MAX),
                       PULSES_MAX, low, (1 << rng.randint(6, 14)) - 1))


def random_job(rng, depth=None, lags=None, edge=0.3, clamp=False, small=False,
               sum_scale=1.0, fp_shift=None):
    depth = rng.randint(0, DEPTH_MAX) if depth is None else depth
    count = random_count(rng, depth, small)
    fp_shift = rng.randint(0, 10) if fp_shift is None else fp_shift
    corr, pairs = random_sums(rng, depth, count, sum_scale)
    job = Job(depth, count, fp_shift, corr, pairs)
    for _ in range(rng.randint(1, 15) if lags is None else lags):
        random_lag(rng, job, rng.random() < edge, clamp)
    return job


def real_job(rng, depth):
    """A job from a random CIR and a real polarity sequence with a gap and a slip,
    its expected results from inline_alias."""
    spacing = rng.randint(0, 2)
    period = 8 << spacing
    window = rng.choice((256, 512, 1024))
    count = rng.choice((64, 200, 1024, 4096))
    pos = np.cumsum(np.full(count, period, dtype=np.int64))
    gap = rng.randint(1, count - 1)
    pos[gap:] += rng.choice((3 * period, 1))
    pol = np.array([rng.choice((-1, 1)) for _ in range(count)], dtype=np.int64)
    checked = np.ones(count, dtype=bool)
    checked[:rng.randint(0, 8)] = False
    used = int(np.count_nonzero(checked))
    pairs_matrix = core.alias_pairs(pos, pol, checked, period, depth)
    corr_model = core.sequence_correlation(pos, pol, checked, period, 2 * depth)
    fp_shift = rng.randint(0, 6)
    scale = 1 << (fp_shift + rng.randint(0, 6))
    cir_i = np.array([int(rng.gauss(0, scale)) for _ in range(window)], dtype=np.int64)
    cir_q = np.array([int(rng.gauss(0, scale)) for _ in range(window)], dtype=np.int64)
    first = rng.randint(0, window - 1)
    for _ in range(rng.randint(1, 6)):
        lag = rng.randint(0, window - 1)
        cir_i[lag] += int(rng.gauss(0, 40 * scale))
        cir_q[lag] += int(rng.gauss(0, 40 * scale))
    energy = (cir_i >> fp_shift) ** 2 + (cir_q >> fp_shift) ** 2
    thr = int(np.median(energy)) * 4
    floor = thr // 8
    desc = {"FP_SHIFT": fp_shift, "SPACING": spacing, "ALIAS_DEPTH": depth, "SIDELOBE": 2,
            "RECIP": core.recip_field(used), "CHK_SPAN": 4}
    offsets = list(range(-rng.randint(0, 10), 5))
    tail = (energy, thr, floor, used)
    alias, centre = core.inline_alias(cir_i, cir_q, desc, first, pairs_matrix, corr_model,
                                      offsets, tail)

    # Lay the sums out as the polarity sums unit does
    corr = [0] * (2 * REACH + 1)
    for d in range(-2 * depth, 2 * depth + 1):
        corr[d + REACH] = int(corr_model[d + 2 * depth])
    pairs = [0] * PAIRS
    offs = core.alias_offsets(depth)
    for j, m_j in enumerate(offs):
        for k, m_k in enumerate(offs):
            a, b = sorted((slot(m_j), slot(m_k)))
            pairs[pair_address(a, b)] = int(pairs_matrix[j, k])
    job = Job(depth, used, fp_shift, corr, pairs)
    a_i = core.span_amplitude(cir_i, fp_shift)
    a_q = core.span_amplitude(cir_q, fp_shift)
    for k, value in zip(offsets, alias):
        lag = first + k
        if 0 <= lag < window:
            x_i, x_q, inside = core.class_amplitudes(a_i, a_q, lag, period, depth)
            lag_tail = core.class_tail(energy, lag, period, depth, thr, floor)
            slope = core.slope_energy(cir_i, cir_q, desc, lag) >> (2 * fp_shift)
        else:
            size = 2 * depth + 1
            x_i, x_q, inside = [0] * size, [0] * size, [False] * size
            lag_tail = 0
            slope = 0
        job.add_lag(x_i, x_q, inside, lag_tail, slope,
                    (value, centre if k == 0 and 0 <= lag < window else None))
    return job


def case_jobs(name, rng):
    jobs = []
    if name == "random":
        for _ in range(60):
            jobs.append(random_job(rng))
    elif name == "edges":
        for depth in range(DEPTH_MAX + 1):
            for _ in range(4):
                jobs.append(random_job(rng, depth=depth, edge=1.0))
    elif name == "clamp":
        for depth in range(DEPTH_MAX + 1):
            jobs.append(random_job(rng, depth=depth, clamp=True, lags=6))
            jobs.append(random_job(rng, depth=depth, clamp=True, lags=4, fp_shift=10))

            # FP_SHIFT past the validation limit of 10, so that terms outgrow
            # their fields and the engine must flag them
            jobs.append(random_job(rng, depth=depth, clamp=True, lags=4,
                                   fp_shift=rng.randint(11, 15)))
    elif name == "real":
        for depth in range(DEPTH_MAX + 1):
            jobs.append(real_job(rng, depth))
            jobs.append(real_job(rng, depth))
    elif name == "timing":
        # D = 8, 15 lags, the stream at full rate, measured by the testbench
        job = random_job(rng, depth=DEPTH_MAX, lags=15, edge=0.0)
        job.measure = 1
        jobs.append(job)
        job = random_job(rng, depth=DEPTH_MAX, lags=15, edge=0.2)
        job.measure = 1
        jobs.append(job)
    elif name == "stall":
        for _ in range(20):
            job = random_job(rng)
            job.stall = rng.choice((30, 60, 90))
            jobs.append(job)
    elif name == "abort":
        for _ in range(24):
            job = random_job(rng, lags=rng.randint(2, 15))
            beats = len(job.lags) * (2 * job.depth + 1)
            job.abort_beat = rng.randint(0, beats - 1)
            job.stall = rng.choice((0, 50))
            jobs.append(job)
            jobs.append(random_job(rng))
    elif name == "back":
        for _ in range(30):
            job = random_job(rng)
            job.gap = rng.choice((0, 0, 1, 5))
            jobs.append(job)
    elif name == "reset":
        for _ in range(12):
            job = random_job(rng, lags=rng.randint(2, 15))
            beats = len(job.lags) * (2 * job.depth + 1)
            job.reset_beat = rng.randint(0, beats - 1)
            jobs.append(job)
            jobs.append(random_job(rng))
    elif name == "small":
        for _ in range(40):
            jobs.append(random_job(rng, small=True))
    return jobs


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("case", choices=CASES)
    parser.add_argument("out", type=Path)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = random.Random(args.seed * 7919 + CASES.index(args.case))
    print("alias_vectors: case %s, seed %d" % (args.case, args.seed))
    jobs = case_jobs(args.case, rng)
    args.out.parent.mkdir(parents=True, exist_ok=True)
    lags = 0
    wide = 0
    with args.out.open("w") as out:
        for job in jobs:
            job.write(out)
            lags += len(job.lags)
            wide += sum(lag["wide"] for lag in job.lags)
    print("alias_vectors: %d jobs, %d lags (%d past a width) in %s" % (len(jobs), lags, wide,
                                                                     args.out))


if __name__ == "__main__":
    main()
