"""Threshold search for the host policy of the checks"""

import argparse
import itertools
import math
import pickle
import sys

import numpy as np

from . import channel, rates
from . import fields as fd

# Checked-pulse count at which the per-frame policy changes group
GROUP_SPLIT = 256

# E_NOISE as a multiple of N times the noise pe, in 1/16 (0 turns the correction off)
SCALES = (0, 16)


def make_grid(margins=(0,)):
    """Settings of each test, the first of each the loosest.

    margins are early-lag noise margins in standard deviations of the noise in
    EARLY. The specification has no such margin, so anything but 0 is a
    trial of a check change.
    """
    return {
        "coherence": [(0, 0)] + list(itertools.product((1, 2, 3, 4, 6, 8, 12, 16, 24, 32),
                                                       (0, 8, 16, 24, 32, 37, 48))),
        "early": [(0, 0xFF, 0)] + list(itertools.product(
            (1, 2, 3, 4, 6, 8), (0x08, 0x10, 0x20, 0x30, 0x40, 0x60, 0x80, 0xC0, 0xFF), margins)),
        "over": [(100, 1024)] + list(itertools.product((4, 6, 8, 10, 12, 16, 20, 24),
                                                       (2, 4, 8, 16, 32, 64, 128))),
        "phase": [(0, 0)] + list(itertools.product((0, 1, 2, 3), (4, 8, 12, 16, 24, 32, 40, 48))),
        "dispersion": [(0xFF, 0, 64)] + list(itertools.product((0x40, 0x60, 0x80, 0xC0, 0xFF),
                                                               (0, 2, 4, 8), (0, 2, 4, 8, 16))),
    }


GRID = make_grid()


def frame_rows(legit, attacks):
    """Frames of the search with their kind: legitimate frames with a path, counted attacks."""
    rows = [("legit", r, r["data"]) for r in legit
            if r["data"]["record"]["STATUS"] == fd.ST_OK]
    for kind in rates.KINDS[1:]:
        rows += [(kind, r, r["data"]) for r in attacks[kind]]
    return rows


def group_of(result):
    """Per-frame policy group: spacing code and checked-pulse range."""
    count = rates.checked_count(result["desc"])
    return result["desc"]["SPACING"], 0 if count < GROUP_SPLIT else 1


class Features:
    """Per-frame arrays from which every test is evaluated exactly."""

    def __init__(self, rows):
        taps = channel.mf_taps()
        count = len(rows)
        self.kind = np.array([rates.KINDS.index(k) for k, _, _ in rows])
        self.present = np.zeros(count, dtype=bool)
        self.index = np.zeros(count, dtype=np.int64)
        self.n = np.ones(count, dtype=np.int64)
        self.noise = np.zeros(count)
        self.t2 = np.zeros(count, dtype=np.int64)
        self.t = np.zeros((count, 2), dtype=np.int64)
        self.e = np.zeros((count, rates.EARLY_LAGS + 1), dtype=np.int64)
        self.c = np.zeros((count, 2, 64), dtype=np.int64)
        self.pe = []
        for k, (_, r, data) in enumerate(rows):
            d = r["desc"]
            self.noise[k] = rates.noise_pe(rates.NOISE_SIGMA, taps, d["MF_SHIFT"],
                                           d["DC_LOG2"] if d["DC_EN"] else None)
            self.pe.append(data.get("pe", np.zeros(0, dtype=np.int32)))
            if "t" not in data:
                continue
            self.present[k] = True
            self.index[k] = data["L"] - data["base"]
            self.n[k] = data["record"]["N"]
            self.t[k] = data["t"]
            self.t2[k] = data["t"][0] ** 2 + data["t"][1] ** 2
            self.e[k] = data["e"]
            self.c[k, 0] = data["c_i"]
            self.c[k, 1] = data["c_q"]
        self.agree = [self._agree(tol) for tol in range(4)]
        self.power = self._power()

    def e_noise(self, scale):
        return np.round(self.n * self.noise * scale / 16.0).astype(np.int64)

    def _agree(self, tol):
        b_t = np.array([int(max(abs(a), abs(b))).bit_length() for a, b in self.t])
        tsh = np.maximum(0, b_t - 15)
        ts = self.t >> tsh[:, None]
        cs = self.c >> 4
        z_r = cs[:, 0] * ts[:, 0:1] + cs[:, 1] * ts[:, 1:2]
        z_i = cs[:, 1] * ts[:, 0:1] - cs[:, 0] * ts[:, 1:2]
        return np.count_nonzero((z_r > 0) & (np.abs(z_i) <= (z_r >> tol)), axis=1)

    def _power(self):
        cs = self.c >> 4
        power = cs[:, 0] ** 2 + cs[:, 1] ** 2
        return power, power.sum(axis=1) >> 6

    def fail(self, test, setting, scale):
        """Frames that fail one test under one setting."""
        e_noise = self.e_noise(scale)
        e_signal = np.maximum(self.e[:, 0] - e_noise, 0)
        if test == "coherence":
            coh, sigmas = setting
            floor = np.round(sigmas / 16.0 * np.sqrt(self.n) * self.noise).astype(np.int64)
            good = (e_signal > floor) & (self.t2 >= coh * self.n * e_signal)
            return ~good
        if test == "early":
            span, thr, sigmas = setting
            margin = np.round(sigmas * np.sqrt(span * self.n) * self.noise).astype(np.int64)
            early = self.e[:, 1:span + 1].sum(axis=1)
            excess = np.maximum(early - span * e_noise - margin, 0)
            return (16 * excess > thr * e_signal) | (self.index < span)
        if test == "over":
            factor, rate = setting
            limit = (self.n * rate + 1023) >> 10
            thr = np.round(factor * self.noise).astype(np.int64)
            count = np.array([len(p) - np.searchsorted(p, t, side="right")
                              for p, t in zip(self.pe, thr)])
            return count > limit
        if test == "phase":
            tol, least = setting
            return self.agree[tol] < least
        if test == "dispersion":
            high, low, most = setting
            power, mean = self.power
            outlying = (16 * power > mean[:, None] * high) | (16 * power < mean[:, None] * low)
            return np.count_nonzero(outlying, axis=1) > most
        raise ValueError(test)


def score(features, fails, budget):
    """(meets the budget, lowest detection, -false alarms) for a set of test failures."""
    rejected = np.zeros(len(features.n), dtype=bool)
    for value in fails.values():
        rejected |= value
    rejected |= ~features.present
    legit = features.kind == 0
    alarms = int(np.count_nonzero(rejected & legit))
    rates_by_kind = []
    for k in range(1, len(rates.KINDS)):
        chosen = features.kind == k
        caught = np.count_nonzero(rejected & chosen)
        rates_by_kind.append(caught / max(1, np.count_nonzero(chosen)))
    if alarms <= budget * np.count_nonzero(legit):
        return (True, min(rates_by_kind), -alarms), rates_by_kind
    return (False, -alarms, min(rates_by_kind)), rates_by_kind


def search(features, budget, passes=3, scale=16, start=None):
    """Coordinate search over the tests, one test at a time, from start (all off)."""
    choice = dict(start) if start else {test: GRID[test][0] for test in GRID}
    fails = {test: features.fail(test, choice[test], scale) for test in GRID}
    for _ in range(passes):
        for test in GRID:
            best = None
            for setting in GRID[test]:
                trial = dict(fails)
                trial[test] = features.fail(test, setting, scale)
                key, _ = score(features, trial, budget)
                if best is None or key > best[0]:
                    best = (key, setting, trial[test])
            choice[test] = best[1]
            fails[test] = best[2]
    return choice, fails


def alarms_of(key):
    """False alarms from a score key."""
    return -key[2] if key[0] else -key[1]


def report(features, starts, budget):
    """Search, then print the chosen setting and what each test adds."""
    best = None
    for scale, start in itertools.product(SCALES, starts):
        choice, fails = search(features, budget, scale=scale, start=start)
        key, by_kind = score(features, fails, budget)
        print("E_NOISE scale %d/16: %s, false alarms %d, detection %s" % (
            scale, choice, alarms_of(key), ", ".join("%.2f%%" % (100 * v) for v in by_kind)),
            flush=True)
        if best is None or key > best[0]:
            best = (key, scale, choice, fails)
    key, scale, choice, fails = best
    by_kind = score(features, fails, budget)[1]
    print("chosen: E_NOISE scale %d/16, %s" % (scale, choice))
    print("false alarms %d, detection %s" % (alarms_of(key), ", ".join("%.2f%%" % (100 * v)
                                                               for v in by_kind)))
    for test in GRID:
        trial = dict(fails)
        trial[test] = np.zeros(len(features.n), dtype=bool)
        off, off_kind = score(features, trial, budget)
        alone = fails[test] & features.present
        for other in GRID:
            if other != test:
                alone = alone & ~fails[other]
        print("  %-10s off: false alarms %d, detection %s; alone rejects %d legitimate" % (
            test, alarms_of(off), ", ".join("%.2f%%" % (100 * v) for v in off_kind),
            int(np.count_nonzero(alone & (features.kind == 0)))))


# Span study grid: the unexplained-energy bound in noise deviations and its alias gain
SPAN_GRID = {
    "UEX_K": (2.0, 2.5, 3.0, 3.5, 4.0, 5.0, 6.0, 8.0, 1e9),
    "PRE_K": (2.0, 2.5, 3.0, 4.0, 5.0, 6.0, 8.0, 1e9),
    "UEX_G": (0.0, 0.5, 1.0),
    "SLF": (0, 2, 4, 6, 8, 10, 12),
}

# Largest alias share of the limit that the policy may take. A larger share lets the
# guessed head of the heavy-alias case (design review row D2) through.
UEX_G_MAX = 1.0

# Quarter-octave energy codes that the over-energy count resolves
CODES = 80

# Over-energy count across the span: margin in pe_noise, OVC_REL, OVC_RATE (0 is off)
OVC_GRID = [(10, 0, 0)] + list(itertools.product((4, 6, 8, 12, 16, 24), (0, 2, 4, 8),
                                                  (8, 16, 32, 64, 128, 192)))

# Settings of the tests kept at F; the over-energy count moves to the span
F_POLICIES = {
    "no over-energy at F": {"OVR_FACTOR": 100, "OVR_RATE": 1024},
    "early-lag only at F": {"OVR_FACTOR": 100, "OVR_RATE": 1024, "PHA_MIN": 0, "DISP_MAX": 64},
}


def span_arrays(rows, span, pre):
    """Per-frame arrays of the span tests over F - pre to F + span.

    U is in noise deviations with the exact noise and without EXPL. The alias and
    relative shares of the limit are in the units of the K settings.
    """
    taps = rates.mf_taps()
    count = len(rows)
    offsets = list(range(-pre, span + 1))
    dev = np.full((count, len(offsets)), -np.inf)
    alias = np.zeros((count, len(offsets)))
    relative = np.zeros((count, len(offsets)))
    above = np.zeros((count, span + 1, CODES + 1), dtype=np.int64)
    coherent = np.zeros((count, span + 1), dtype=np.int64)
    n = np.zeros(count)
    noise_of = np.zeros(count)
    floor = np.zeros(count)
    centre = np.full(count, np.inf)
    for j, (_, r, data) in enumerate(rows):
        found = data.get("span")
        if found is None or any(k not in found["lags"] for k in range(span + 1)):
            continue
        desc = r["desc"]
        dc_log2 = desc["DC_LOG2"] if desc["DC_EN"] else None
        noise = rates.noise_pe(rates.NOISE_SIGMA, taps, desc["MF_SHIFT"], dc_log2)
        size = data["record"]["N"]
        n[j] = size
        noise_of[j] = noise
        square = 256.0 * size * size
        deviation = math.sqrt(size) * noise
        rel = rates.span_fields(desc, size, noise, rates.SPAN_POLICY,
                                found.get("duration", 0))["UEX_REL"]
        rel = (rel + rates.core.REL_FLOOR) / float(1 << rates.core.REL_FRACTION)
        floor[j] = (size - 1 - 2 * rates.alias_depth(desc)) / math.sqrt(size)
        centre[j] = 16.0 * found["centre"] / max(found["THR"], 1)
        recip = {"RECIP": rates.core.recip_field(size), "OVC_REL": 0, "OVR_THR": 0}
        for c, k in enumerate(offsets):
            if k not in found["lags"]:
                continue
            lag = found["lags"][k]
            coh = size * float(lag["T_I"] ** 2 + lag["T_Q"] ** 2)
            predicted = float(lag["ALIAS"] + lag["TAIL"])
            timing = (lag.get("SLOPE", 0) * found["jitter"]) >> 10
            dev[j, c] = (square * lag["E"] - coh - predicted - timing) / square / deviation
            alias[j, c] = max(predicted, 0.0) / square / (size * noise)
            relative[j, c] = rel * (coh + max(predicted, 0.0)) / square / deviation
            if k >= 0:
                histogram = np.bincount(
                    rates.core.octave_code(lag["pe_top"].astype(np.int64)) + 1,
                    minlength=CODES + 1)[:CODES + 1]
                above[j, k] = histogram.sum() - np.cumsum(histogram)
                coherent[j, k] = rates.core.over_threshold(lag["T_I"], lag["T_Q"], size, recip)
    return dev, alias, relative, above, coherent, n, noise_of, floor, centre


def over_fails(above, coherent, n, noise_of, setting, scale):
    """Frames whose over-energy count fails at any span lag under one setting."""
    margin, rel, rate = setting
    if not rate:
        return np.zeros(len(n), dtype=bool)
    allowed = n * rate / 1024.0
    limit = np.ceil(allowed + 3.0 * np.sqrt(allowed))
    extra = np.round(margin * noise_of * scale).astype(np.int64)
    threshold = coherent + ((coherent * rel) >> 3) + extra[:, None]
    code = np.minimum(rates.core.octave_code(threshold) + 1, CODES)
    count = np.take_along_axis(above, code[:, :, None], axis=2)[:, :, 0]
    return np.any(count > limit[:, None], axis=1) & (n > 0)


# Host noise margins in dB; the budget must hold with the estimate NOISE_LOW_DB low
MARGINS_DB = (0.0, 0.25, 0.5, 0.75, 1.0)
NOISE_LOW_DB = -0.5


def span_search(legit, attacks, budget, span, pre=rates.PRE_STUDY):
    """Best span policy on the tuning set: highest weaker detection within the budget.

    The budget holds the false alarms that the span tests add to those of the
    tests at F. They are counted with the host's noise estimate NOISE_LOW_DB low and
    the detection with an exact estimate, each raised by the host margin. A frame
    whose tested lags leave the checked lags counts as rejected (OUTSIDE).
    """
    rows = frame_rows(legit, attacks)
    kind = np.array([rates.KINDS.index(k) for k, _, _ in rows])
    dev, alias, relative, above, coherent, n, noise_of, floor, centre = span_arrays(
        rows, span, pre)
    outside = n == 0
    legit_count = int(np.count_nonzero(kind == 0))
    print("span search over %d legitimate and %d attacked frames, F - %d to F + %d, budget "
          "%.2f%%, %d frames with lags outside" % (
              legit_count, len(rows) - legit_count, pre, span, 100 * budget,
              int(np.count_nonzero(outside))), flush=True)

    # Tests kept at F under each policy
    at_f = {}
    for name, change in F_POLICIES.items():
        policy = dict(rates.POLICY, **change)
        at_f[name] = np.zeros(len(rows), dtype=bool)
        for j, (_, r, data) in enumerate(rows):
            desc = dict(r["desc"])
            desc.update(rates.host_policy(rates.NOISE_SIGMA, rates.mf_taps(), desc["MF_SHIFT"],
                                          rates.checked_count(desc),
                                          desc["DC_LOG2"] if desc["DC_EN"] else None, policy))
            at_f[name][j] = rates.verdict(data, desc) != 0

    # Over-energy counts of every setting, with the estimate low and exact
    over = {}
    for margin_db in MARGINS_DB:
        for setting in OVC_GRID:
            over[(margin_db, setting)] = [
                over_fails(above, coherent, n, noise_of, setting,
                           10 ** ((margin_db + error) / 10.0))
                for error in (NOISE_LOW_DB, 0.0)]
    print("over-energy counts evaluated", flush=True)

    # Budget the false alarms that the span tests add to those of the tests at F
    base_alarms = {name: int(np.count_nonzero(at_f[name] & (kind == 0))) for name in at_f}
    print("false alarms of the tests at F alone: %s" % ", ".join(
        "%s %d" % kv for kv in sorted(base_alarms.items())), flush=True)

    early = slice(0, pre)
    late = slice(pre, pre + span + 1)
    results = []
    for margin_db, gain in itertools.product(MARGINS_DB, SPAN_GRID["UEX_G"]):
        scales = [10 ** ((margin_db + error) / 10.0) for error in (NOISE_LOW_DB, 0.0)]
        slack = [dev - floor[:, None] * f - gain * alias - relative for f in scales]
        fails_late = {k: [np.any(v[:, late] > k * f, axis=1) for v, f in zip(slack, scales)]
                      for k in SPAN_GRID["UEX_K"]}
        fails_early = {k: [np.any(v[:, early] > k * f, axis=1) for v, f in zip(slack, scales)]
                       for k in SPAN_GRID["PRE_K"]}
        for k_value, pre_k, slf in itertools.product(SPAN_GRID["UEX_K"], SPAN_GRID["PRE_K"],
                                                     SPAN_GRID["SLF"]):
            weak = centre < slf
            tests = [fails_late[k_value][e] | fails_early[pre_k][e] | weak | outside
                     for e in range(2)]
            for name in F_POLICIES:
                reject_low = at_f[name] | tests[0]
                reject = at_f[name] | tests[1]
                alarms = int(np.count_nonzero(reject_low & (kind == 0)))
                if alarms - base_alarms[name] > budget * legit_count:
                    continue
                found = [float(np.mean(reject[kind == k])) for k in (1, 2)]
                results.append((min(found), found, alarms, name, k_value, pre_k, gain,
                                slf, margin_db, OVC_GRID[0], tests))

    # Add the over-energy count to the best setting of each margin
    best = {}
    for item in sorted(results, key=lambda item: (-item[0], -sum(item[1]), item[2])):
        best.setdefault(item[8], item)
    for margin_db, item in best.items():
        for setting in OVC_GRID[1:]:
            counted = over[(margin_db, setting)]
            reject_low = at_f[item[3]] | item[10][0] | counted[0]
            reject = at_f[item[3]] | item[10][1] | counted[1]
            alarms = int(np.count_nonzero(reject_low & (kind == 0)))
            if alarms - base_alarms[item[3]] > budget * legit_count:
                continue
            found = [float(np.mean(reject[kind == k])) for k in (1, 2)]
            results.append((min(found), found, alarms) + item[3:9] + (setting, None))
        for setting in OVC_GRID[1:]:
            counted = over[(margin_db, setting)]
            alarms = int(np.count_nonzero((at_f[item[3]] | counted[0]) & (kind == 0)))
            if alarms - base_alarms[item[3]] > budget * legit_count:
                continue
            reject = at_f[item[3]] | counted[1]
            found = [float(np.mean(reject[kind == k])) for k in (1, 2)]
            results.append((min(found), found, alarms, item[3], 1e9, 1e9, 0.0, 0, margin_db,
                            setting, None))
    results.sort(key=lambda item: (-item[0], -sum(item[1]), item[2]))
    line = ("Cicada %.2f%%, early-detect/late-commit %.2f%%, false alarms %d with the estimate "
            "%.1f dB low: F tests %s, UEX_K %g, PRE_K %g, UEX_G %g, SLF %d, host margin "
            "%.2f dB, over-energy margin %d, OVC_REL %d, OVC_RATE %d")
    for item in results[:12]:
        print("  " + line % (100 * item[1][0], 100 * item[1][1], item[2], -NOISE_LOW_DB,
                             *item[3:9], *item[9]))
    for name, keep in (("with the early-lag test alone at F",
                        lambda item: item[3] == "early-lag only at F"),
                       ("without the over-energy count", lambda item: item[9][2] == 0),
                       ("with the over-energy count on", lambda item: item[9][2] != 0),
                       ("without the earlier lags", lambda item: item[5] > 1e8),
                       ("without the weak first-path test", lambda item: item[7] == 0),
                       ("with the over-energy count alone",
                        lambda item: item[4] > 1e8 and item[5] > 1e8 and item[7] == 0)):
        for item in [item for item in results if keep(item)][:1]:
            print("  best %s: " % name + line % (
                100 * item[1][0], 100 * item[1][1], item[2], -NOISE_LOW_DB, *item[3:9],
                *item[9]))
    return results[0] if results else None


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("results", help="pickle written by dv.model.rates --save")
    parser.add_argument("--budget", type=float, default=0.005,
                        help="largest share of false alarms on the tuning set")
    parser.add_argument("--margins", default="0",
                        help="early-lag noise margins to try, in standard deviations")
    parser.add_argument("--groups", action="store_true",
                        help="search each spacing and checked-pulse range on its own")
    parser.add_argument("--restarts", type=int, default=0,
                        help="further searches from random starting settings")
    parser.add_argument("--span", type=int, default=0,
                        help="search the span tests over F to F + SPAN instead")
    parser.add_argument("--reach", action="store_true",
                        help="the results were run with the MF taps confined to taps 6 to 9")
    args = parser.parse_args(argv)
    rates.REACH = args.reach
    GRID.update(make_grid(tuple(float(v) for v in args.margins.split(","))))
    with open(args.results, "rb") as source:
        legit, drawn, attacks = pickle.load(source)
    if args.span:
        span_search(legit, attacks, args.budget, args.span)
        return 0
    rows = frame_rows(legit, attacks)
    features = Features(rows)
    print("search over %d legitimate and %s counted attacked frames, budget %.2f%%" % (
        np.count_nonzero(features.kind == 0),
        ", ".join("%d %s" % (np.count_nonzero(features.kind == k), rates.ATTACK_NAMES[kind])
                  for k, kind in enumerate(rates.KINDS) if k), 100 * args.budget), flush=True)
    starts = [None]
    rng = np.random.default_rng(args.restarts)
    for _ in range(args.restarts):
        starts.append({test: GRID[test][int(rng.integers(0, len(GRID[test])))] for test in GRID})
    if args.groups:
        for group in sorted(set(group_of(r) for _, r, _ in rows)):
            chosen = [row for row in rows if group_of(row[1]) == group]
            print("group spacing code %d, %s %d checked pulses:" % (
                group[0], "under" if group[1] == 0 else "at least", GROUP_SPLIT))
            report(Features(chosen), starts, args.budget)
        return 0
    report(features, starts, args.budget)
    return 0


if __name__ == "__main__":
    sys.exit(main())
