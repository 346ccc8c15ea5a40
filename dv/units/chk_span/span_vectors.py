#!/usr/bin/env python3
"""Write span check test vectors, with expected results from the reference model.

Lag results, ALIAS, SLOPE and the residual sums are drawn at random or built
for one edge case; the expected RECIP, JITTER, reason bits and metrics beats
come from recip_field, jitter_field, checker_span, weak_first_path,
narrow_peak and span_beats.

Usage: span_vectors.py CASE OUT_FILE [--seed N] [--verify]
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

LAGS = 64
SLOTS = 16
T_BITS = 26
E_BITS = 32
ALIAS_BITS = 80
SLOPE_BITS = 58
CENTRE_BITS = 56
THR_FULL_BITS = 36
CASES = ("random", "boundary", "cut", "spans", "overflow", "outside", "weak", "narrow", "jitter")


def word(value, bits):
    return int(value) & ((1 << bits) - 1)


def expl_field(rng, shift_max=fd.EXPL_SHIFT_MAX):
    return rng.randrange(1 << 11) | rng.randint(0, shift_max) << 11


def coh_field(rng, shift_max=fd.COH_SHIFT_MAX):
    return rng.randrange(1, 1 << 7) | rng.randint(0, shift_max) << 7


def base_desc(rng, verify):
    """Span fields that pass validation for the build."""
    desc = {
        "SPAN_EN": 1,
        "CHK_SPAN": rng.randint(0, fd.CHK_SPAN_MAX),
        "PRE_SPAN": rng.randint(0, fd.PRE_SPAN_MAX),
        "PRE_SCALE": rng.randint(1, 15),
        "UEX_REL": rng.randrange(256),
        "UEX_GAIN": rng.randrange(256),
        "UEX_THR": expl_field(rng) or 1,
        "COH_MIN": coh_field(rng) if (verify or rng.random() < 0.7) else 0,
        "SLF_FRAC": 0 if verify else rng.choice([0, rng.randint(1, 15)]),
        "NARROW_MIN": 0,
        "NARROW_FRAC": 0,
    }
    if desc["UEX_THR"] & 0x7FF == 0:
        desc["UEX_THR"] |= 1
    if not verify and rng.random() < 0.6:
        desc["NARROW_FRAC"] = rng.randint(1, 15)
        desc["NARROW_MIN"] = coh_field(rng)
    for k in range(fd.CHK_SPAN_MAX + 1):
        desc["EXPL_%d" % k] = expl_field(rng)
    desc["EXPL_PRE"] = expl_field(rng)
    return desc


def residuals(rng, count, scale):
    """Per-pulse residuals in 2^-30 sample and their sums as the scheduler hands them over."""
    np_rng = np.random.default_rng(rng.randrange(1 << 32))
    resid = np_rng.integers(-scale, scale + 1, count, dtype=np.int64)
    resid += np_rng.integers(-scale // 4 - 1, scale // 4 + 1, dtype=np.int64)
    r = resid >> 14
    return resid, int(r.sum()), int((r * r).sum())


def random_lags(rng, count, desc):
    """E and T of the 64 checker lags, a mix of noise-like and coherent lags."""
    e = []
    t_i = []
    t_q = []
    for _ in range(LAGS):
        mode = rng.random()
        if mode < 0.3:
            a = rng.randint(-(1 << 25), (1 << 25) - 1)
            b = rng.randint(-(1 << 25), (1 << 25) - 1)
            energy = rng.randrange(1 << E_BITS)
        else:
            amp = 1 << rng.randint(4, 25)
            a = rng.randint(-amp, amp - 1)
            b = rng.randint(-amp, amp - 1)
            coherent = (a * a + b * b) // (256 * count)
            energy = coherent + rng.randint(0, max(1, coherent // 4)) + rng.randrange(1 << 20)
            energy = min(energy, (1 << E_BITS) - 1)
        e.append(energy)
        t_i.append(a)
        t_q.append(b)
    return e, t_i, t_q


def alias_terms(rng, count, e, t_i, t_q, index, desc, verify):
    """ALIAS, SLOPE, centre and wide flag for each streamed lag k from -PRE_SPAN."""
    out = {}
    for k in range(-desc["PRE_SPAN"], desc["CHK_SPAN"] + 1):
        if verify:
            out[k] = (0, 0, 0, 0)
            continue
        i = index + k
        unexplained = 0
        if 0 <= i < LAGS:
            unexplained = 256 * count * count * e[i] - count * (t_i[i] ** 2 + t_q[i] ** 2)
        choice = rng.random()
        if choice < 0.4:
            alias = unexplained + rng.randint(-(1 << 40), 1 << 40)
        elif choice < 0.7:
            alias = rng.randint(0, max(1, abs(unexplained))) if unexplained else 0
        elif choice < 0.9:
            alias = rng.randint(-(1 << 60), 1 << 60)
        else:
            alias = rng.randint(-(1 << (ALIAS_BITS - 1)), (1 << (ALIAS_BITS - 1)) - 1)
        alias = max(min(alias, (1 << (ALIAS_BITS - 1)) - 1), -(1 << (ALIAS_BITS - 1)))
        slope = rng.randrange(1 << rng.choice([0, 20, 40, SLOPE_BITS]))
        centre = rng.randrange(1 << rng.choice([20, 40, CENTRE_BITS]))
        out[k] = (alias, slope, centre, 0)
    return out


class Case:
    def __init__(self, desc, count, resid_sums, jitter, thr_full, index, e, t_i, t_q, stream,
                 stall=0):
        self.desc = desc
        self.count = count
        self.s1, self.s2 = resid_sums
        self.jitter = jitter
        self.thr_full = thr_full
        self.index = index
        self.e = e
        self.t_i = t_i
        self.t_q = t_q
        self.stream = stream
        self.stall = stall


def expected(case, verify):
    """Model results of one case: RECIP, its length, JITTER, OUTSIDE, reason, beats and a check mask."""
    desc = dict(case.desc)
    count = case.count
    recip = core.recip_field(count)
    jitter = 0 if verify else case.jitter
    index = case.index
    if index + desc["CHK_SPAN"] > LAGS - 1:
        return recip, count.bit_length(), jitter, 1, 0, [], 0
    fields = dict(desc, RECIP=recip, JITTER=jitter)
    lags = {}
    wide_mask = 0
    for k in core.span_offsets(desc, index):
        alias, slope, _, wide = case.stream[k]
        if wide:
            # The model sees the value that the engine could not carry
            alias += (1 << ALIAS_BITS) if alias >= 0 else -(1 << ALIAS_BITS)
            wide_mask |= 1 << (k + desc["PRE_SPAN"])
        i = index + k
        lags[k] = {"E": case.e[i], "T_I": case.t_i[i], "T_Q": case.t_q[i], "ALIAS": alias,
                   "SLOPE": slope}
    fail_span, fail_pre, margins = core.checker_span(lags, fields, count)
    t0_i, t0_q = case.t_i[index], case.t_q[index]
    reason = 0
    if fail_span:
        reason |= 1
    if fail_pre:
        reason |= 2
    if verify:
        weak = core.weak_first_path(0, 0, t0_i, t0_q, count, desc)
        energy = t0_i * t0_i + t0_q * t0_q
    else:
        centre = case.stream[0][2]
        weak = core.weak_first_path(centre, case.thr_full, t0_i, t0_q, count, desc)
        near = [(case.t_i[j], case.t_q[j]) if 0 <= j < LAGS else (None, None)
                for j in (index - 1, index, index + 1)]
        if core.narrow_peak(near[0], near[1], near[2], count, desc):
            reason |= 1
        energy = centre
    if weak:
        reason |= 4
    beats = core.span_beats(desc, margins, energy)
    check = ((1 << len(beats)) - 1) & ~wide_mask
    return recip, count.bit_length(), jitter, 0, reason, beats, check


def draw_case(rng, verify, desc=None, count=None, index=None):
    desc = desc or base_desc(rng, verify)
    count = count or rng.choice([64, 65, 127, 128, 1000, 1024, 4095, 4096, 8191, 16384,
                                 rng.randint(64, 16384)])
    scale = 1 << rng.choice([10, 16, 20, 24, 28])
    resid, s1, s2 = residuals(rng, count, scale)
    jitter = core.jitter_field(resid, count)
    if index is None:
        index = rng.randint(desc["PRE_SPAN"] // 2, LAGS - 1 - desc["CHK_SPAN"])
    e, t_i, t_q = random_lags(rng, count, desc)
    stream = alias_terms(rng, count, e, t_i, t_q, index, desc, verify)
    thr_full = rng.randrange(1 << rng.choice([20, 30, THR_FULL_BITS]))
    return Case(desc, count, (s1, s2), jitter, thr_full, index, e, t_i, t_q, stream,
                rng.choice([0, 0, 30, 70]))


def boundary_cases(rng, verify):
    """U exactly at its limit, one unit over and one under, at each lag."""
    cases = []
    for delta in (-1, 0, 1):
        desc = base_desc(rng, verify)
        desc["COH_MIN"] = desc["COH_MIN"] if verify else 0
        desc["SLF_FRAC"] = 0
        desc["NARROW_FRAC"] = 0
        case = draw_case(rng, verify, desc)
        case.jitter = 0 if verify else case.jitter
        count = case.count
        square = 256 * count * count
        rel = desc["UEX_REL"] + core.REL_FLOOR
        threshold = core.expl_value(desc["UEX_THR"])
        for k in range(-desc["PRE_SPAN"], desc["CHK_SPAN"] + 1):
            i = case.index + k
            if not 0 <= i < LAGS:
                continue
            expl = core.expl_value(desc["EXPL_PRE"] if k < 0 else desc["EXPL_%d" % k])
            thr = (threshold * desc["PRE_SCALE"]) >> 2 if k < 0 else threshold
            if verify:
                case.t_i[i] = 0
                case.t_q[i] = 0
                case.e[i] = max(0, min(expl + thr + delta, (1 << E_BITS) - 1))
                continue
            a = rng.randint(-(1 << 20), 1 << 20)
            b = rng.randint(-(1 << 20), 1 << 20)
            coherent = count * (a * a + b * b)
            energy = rng.randint(0, expl + thr) if expl + thr < (1 << E_BITS) else expl
            alias = (square * (energy - expl - thr) - coherent - ((coherent * rel) >> 10)
                     - delta)
            if alias > 0 or alias < -(1 << (ALIAS_BITS - 1)):
                continue
            case.t_i[i], case.t_q[i], case.e[i] = a, b, energy
            case.stream[k] = (alias, 0, case.stream[k][2], 0)
        cases.append(case)
    return cases


def stale_pair(rng, verify):
    """A width test with a strong later neighbour, then one at lag 63, which has none.

    The second case's result depends on the earlier neighbour alone, so a
    neighbour kept from the first case would change it.
    """
    if verify:
        return []
    cases = []
    for index, chk_span in ((30, rng.randint(0, fd.CHK_SPAN_MAX)), (LAGS - 1, 0)):
        desc = base_desc(rng, verify)
        desc.update(CHK_SPAN=chk_span, NARROW_FRAC=15, NARROW_MIN=1)
        case = draw_case(rng, verify, desc, index=index)
        case.t_i[index], case.t_q[index] = 1 << 20, 0
        case.t_i[index - 1], case.t_q[index - 1] = 0, 0
        if index + 1 < LAGS:
            case.t_i[index + 1], case.t_q[index + 1] = 1 << 20, 0
        cases.append(case)
    return cases


def make_cases(name, rng, verify):
    if name == "random":
        # Random lags, with a few cases of each edge mixed in
        cases = [draw_case(rng, verify) for _ in range(40)]
        cases += boundary_cases(rng, verify)
        for edge in ("narrow", "weak", "outside", "cut"):
            cases += make_cases(edge, rng, verify)[:5]
        rng.shuffle(cases)
        return cases + stale_pair(rng, verify)
    if name == "boundary":
        return [c for _ in range(6) for c in boundary_cases(rng, verify)]
    if name == "cut":
        out = []
        for pre in range(1, fd.PRE_SPAN_MAX + 1):
            desc = base_desc(rng, verify)
            desc["PRE_SPAN"] = pre
            for index in sorted({0, pre // 2, pre - 1, pre, pre + 1}):
                out.append(draw_case(rng, verify, desc, index=index))
        return out
    if name == "spans":
        out = []
        for chk in range(fd.CHK_SPAN_MAX + 1):
            for pre in range(fd.PRE_SPAN_MAX + 1):
                desc = base_desc(rng, verify)
                desc["CHK_SPAN"], desc["PRE_SPAN"] = chk, pre
                out.append(draw_case(rng, verify, desc))
        return out
    if name == "overflow":
        out = []
        for _ in range(12):
            case = draw_case(rng, verify)
            for k in list(case.stream):
                alias, slope, centre, _ = case.stream[k]
                if not verify and rng.random() < 0.5:
                    case.stream[k] = (alias, slope, centre, 1)
                elif not verify:
                    big = (1 << (ALIAS_BITS - 1)) - 1
                    case.stream[k] = (rng.choice([big, -big - 1]), (1 << SLOPE_BITS) - 1, centre, 0)
            if verify:
                for i in range(LAGS):
                    case.e[i] = rng.choice([0, (1 << E_BITS) - 1])
                    case.t_i[i] = rng.choice([-(1 << 25), (1 << 25) - 1])
                    case.t_q[i] = rng.choice([-(1 << 25), (1 << 25) - 1])
            out.append(case)
        return out
    if name == "outside":
        out = []
        for chk in range(fd.CHK_SPAN_MAX + 1):
            desc = base_desc(rng, verify)
            desc["CHK_SPAN"] = chk
            for index in sorted({LAGS - 1 - chk, min(LAGS - chk, LAGS - 1), LAGS - 1}):
                out.append(draw_case(rng, verify, desc, index=index))
        return out
    if name == "weak":
        out = []
        for _ in range(16):
            desc = base_desc(rng, verify)
            desc["COH_MIN"] = coh_field(rng)
            case = draw_case(rng, verify, desc)
            limit = 256 * case.count * core.coh_value(desc["COH_MIN"])
            # Put |T(F)|^2 just below, at or just above the COH_MIN energy
            target = max(0, limit + rng.choice([-1, 0, 1]))
            root = int(np.sqrt(target))
            while root * root > target:
                root -= 1
            if root < (1 << 25):
                case.t_i[case.index] = root
                case.t_q[case.index] = 0
            if not verify and desc["SLF_FRAC"]:
                centre_limit = case.thr_full * desc["SLF_FRAC"]
                centre = max(0, (centre_limit >> 4) + rng.choice([-1, 0, 1]))
                alias, slope, _, wide = case.stream[0]
                case.stream[0] = (alias, slope, min(centre, (1 << CENTRE_BITS) - 1), wide)
            out.append(case)
        return out
    if name == "narrow":
        out = []
        for _ in range(20):
            desc = base_desc(rng, verify)
            if not verify:
                desc["NARROW_FRAC"] = rng.randint(1, 15)
                desc["NARROW_MIN"] = coh_field(rng, 10)
            index = rng.choice([0, 1, 31, LAGS - 2 - desc["CHK_SPAN"], LAGS - 1 - desc["CHK_SPAN"]])
            index = max(index, 0)
            case = draw_case(rng, verify, desc, index=index)
            c = case.t_i[index], case.t_q[index]
            power = c[0] ** 2 + c[1] ** 2
            # Put a neighbour's in-phase part at the NARROW_FRAC boundary
            side = index + rng.choice([-1, 1])
            if 0 <= side < LAGS and c[0] and not verify:
                target = (desc["NARROW_FRAC"] * power) >> 4
                target += rng.choice([-1, 0, 1])
                a = target // c[0]
                if abs(a) < (1 << 25):
                    case.t_i[side] = a
                    case.t_q[side] = 0
            out.append(case)
        return out + stale_pair(rng, verify)
    if name == "jitter":
        out = []
        for scale in (1, 1 << 14, 1 << 20, 1 << 26, 1 << 29):
            case = draw_case(rng, verify)
            resid, s1, s2 = residuals(rng, case.count, scale)
            case.s1, case.s2 = s1, s2
            case.jitter = core.jitter_field(resid, case.count)
            out.append(case)
        return out
    raise ValueError(name)


def write(cases, path, verify):
    lines = ["%x" % len(cases)]
    for case in cases:
        d = case.desc
        expl = 0
        for k in range(fd.CHK_SPAN_MAX + 1):
            expl |= d["EXPL_%d" % k] << (16 * k)
        expl |= d["EXPL_PRE"] << (16 * (fd.CHK_SPAN_MAX + 1))
        head = [case.count, d["CHK_SPAN"], d["PRE_SPAN"], d["PRE_SCALE"], d["UEX_REL"],
                d["UEX_GAIN"], d["UEX_THR"], d["COH_MIN"], d["SLF_FRAC"], d["NARROW_MIN"],
                d["NARROW_FRAC"], expl, word(case.s1, 31), case.s2, case.thr_full, case.index,
                case.stall]
        lines.append(" ".join("%x" % v for v in head))
        for i in range(LAGS):
            lines.append("%x %x %x" % (case.e[i], word(case.t_i[i], T_BITS),
                                       word(case.t_q[i], T_BITS)))
        for k in range(-d["PRE_SPAN"], d["CHK_SPAN"] + 1):
            alias, slope, centre, wide = case.stream[k]
            lines.append("%x %x %x %x" % (word(alias, ALIAS_BITS), slope, centre, wide))
        recip, length, jitter, outside, reason, beats, check = expected(case, verify)
        lines.append("%x %x %x %x %x %x %x" % (recip, length, jitter, outside, reason, len(beats),
                                               check))
        lines.append(" ".join("%x" % b for b in beats + [0] * (SLOTS - len(beats))))
    Path(path).parent.mkdir(parents=True, exist_ok=True)
    Path(path).write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("case", choices=CASES)
    parser.add_argument("out")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--verify", action="store_true")
    args = parser.parse_args()
    rng = random.Random(args.seed * 7919 + CASES.index(args.case))
    cases = make_cases(args.case, rng, args.verify)
    write(cases, args.out, args.verify)
    reasons = [expected(c, args.verify)[4] for c in cases]
    print("span_vectors: %d cases of %s, %d with a span reason, %d outside" % (
        len(cases), args.case, sum(1 for r in reasons if r),
        sum(expected(c, args.verify)[3] for c in cases)))


if __name__ == "__main__":
    main()
