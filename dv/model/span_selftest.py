"""Checks of the span tests and the alias predictor"""

import math
import sys

import numpy as np

from . import channel, core, rates
from . import fields as fd
from .vectors import auto_fp_shift, default_desc

KEY = rates.KEY
failures = []


def check(name, condition, detail=""):
    print("%-60s %s %s" % (name, "ok" if condition else "FAIL", detail))
    if not condition:
        failures.append(name)


def heavy_alias_desc(seed):
    """Spacing 4, W = 512, one segment of 1,024 pulses, register placement."""
    return default_desc(SPACING=0, NSEG=0, WINDOW=512, SEG_LEN0=1024, PLACE=0,
                        FP_SHIFT=auto_fp_shift(1024), SB_SPAN=7, PLACE_LAG=108, SEED=seed)


def run(desc, frame):
    """Record, checker values and span fields of one frame under the study policy."""
    taps = channel.mf_taps()
    tpl0, tpl1 = channel.fit_templates()
    inc, phase = channel.nco_fields(frame)
    desc.update({"NCO_INC": inc, "NCO_PHASE0": phase})
    rates.frame_fields(desc, taps)
    rec, _, _, info = core.run_frame(desc, KEY, taps, tpl0, tpl1, frame.x_i, frame.x_q)
    return rec, info


def span_fields(desc, rec, policy=None):
    """Span-test fields of the study policy for one frame."""
    noise = rates.noise_pe(rates.NOISE_SIGMA, channel.mf_taps(), desc["MF_SHIFT"],
                           desc["DC_LOG2"])
    pos, resid, _ = core.pulse_positions(desc)
    resid = resid / float(1 << 30)
    return rates.span_fields(desc, rec["N"], noise, policy or rates.SPAN_POLICY,
                             float(np.sum((resid - resid.mean()) ** 2)))


def span_values(desc, rec, info, naive=False, policy=None):
    """Unexplained energy in noise deviations at F to F + CHK_SPAN, and the failing lags."""
    count = rec["N"]
    noise = rates.noise_pe(rates.NOISE_SIGMA, channel.mf_taps(), desc["MF_SHIFT"],
                           desc["DC_LOG2"])
    fields = dict(desc, **span_fields(desc, rec, policy))
    period = fd.spacing_samples(desc)
    first = info["fp"]["L"]
    if naive:
        # Sum the CIR energy over the residue class, as the first review proposal did
        cir_i, cir_q = info["cir"]
        alias = []
        for k in range(fields["CHK_SPAN"] + 1):
            lags = [first + k + m * period for m in range(1, 64)
                    if first + k + m * period < desc["WINDOW"]]
            alias.append(count * sum(int(cir_i[l]) ** 2 + int(cir_q[l]) ** 2 for l in lags))
    else:
        pairs = core.alias_pairs(info["pos"], info["pol"], info["used"], period,
                                 fields["ALIAS_DEPTH"])
        alias = core.inline_alias(*info["cir"], fields, first, pairs)
    slope = [core.slope_energy(*info["cir"], fields, first + k)
             for k in range(fields["CHK_SPAN"] + 1)]
    fail, values = core.checker_span(info["acc"], fields, first, info["base"], count, alias,
                                     slope=slope)
    scale = 256.0 * count * count * math.sqrt(count) * noise
    return [v / scale for v in values], fail


def check_heavy_alias():
    """A +5 dB first path with a +11 dB path 8 samples later at spacing 4."""
    profile = (np.array([0.0, 8.0]), np.array([1.0, 10 ** (6 / 20.0) * 1j]))
    worst = []
    naive = []
    for seed in range(6):
        desc = heavy_alias_desc(0x5100 + seed)
        frame = channel.Frame(desc, KEY, np.random.default_rng(seed), snr_db=5.0,
                              path_lag=100.0, profile=profile)
        rec, info = run(desc, frame)
        if rec["STATUS"] != fd.ST_OK:
            check("heavy alias frame %d finds a path" % seed, False)
            continue
        values, fail = span_values(desc, rec, info)
        exact = dict(rates.SPAN_POLICY, MARGIN_DB=0.0)
        predicted = span_values(desc, rec, info, policy=exact)[0]
        worst.append(max(abs(v) for v in predicted))
        naive.append(min(span_values(desc, rec, info, naive=True, policy=exact)[0]))
        print("  predictor error with the exact noise: " +
              " ".join("%+.1f" % v for v in predicted))
        check("heavy alias frame %d passes the span tests" % seed, fail == 0,
              "unexplained " + " ".join("%+.1f" % v for v in values))
    check("predictor within 4 deviations on every lag", max(worst) < 4.0,
          "largest %.1f" % max(worst))
    check("residue-class sum over-subtracts", min(naive) < -20.0,
          "down to %.0f deviations" % min(naive))

    # Add a guessed head at the first path, about 30 deviations of noise
    for seed in range(3):
        desc = heavy_alias_desc(0x5200 + seed)
        frame = channel.Frame(desc, KEY, np.random.default_rng(seed), snr_db=5.0,
                              path_lag=100.0, profile=profile, attack="cicada",
                              attack_db=-5.0, attack_shift=1.0,
                              attack_rng=np.random.default_rng([seed, 9]))
        rec, info = run(desc, frame)
        values, fail = span_values(desc, rec, info)
        check("guessed head under heavy alias %d fails the span tests" % seed, fail != 0,
              "unexplained " + " ".join("%+.1f" % v for v in values))

        # Run the same frame with SPAN_EN through the whole model
        spanned = dict(desc, SPAN_EN=1, **span_fields(desc, rec))
        whole, _ = run(spanned, frame)
        check("record of frame %d carries the SPAN reason" % seed,
              whole["REASON"] >> core.RSN_SPAN & 1 == 1, "reason %02x" % whole["REASON"])


def check_pairs():
    """Pair sums against a direct count, with a gap and a slip left out."""
    desc = default_desc(SPACING=0, NSEG=1, SEG_LEN0=100, SEG_LEN1=80, GAP0=3,
                        DRIFT=channel.ppm_fields(40.0)[0], SEED=77)
    pos, _, _ = core.pulse_positions(desc)
    pol = core.polarities(KEY, 77, len(pos))
    checked = np.ones(len(pos), dtype=bool)
    checked[:7] = False
    pairs = core.alias_pairs(pos, pol, checked, 8, 3)
    offsets = core.alias_offsets(3)
    good = True
    for j, m in enumerate(offsets):
        for k, n in enumerate(offsets):
            total = 0
            for p in np.nonzero(checked)[0]:
                a, b = p - m, p - n
                if 0 <= a < len(pos) and 0 <= b < len(pos) and pos[p] - pos[a] == 8 * m \
                        and pos[p] - pos[b] == 8 * n:
                    total += pol[a] * pol[b]
            good &= int(pairs[j, k]) == total
    check("alias pair sums match a direct count", good)
    check("a pulse across the gap has no partner",
          int(pairs[offsets.index(1), offsets.index(1)]) <= 172)


def main():
    print("span test self-test, policy %s" % ", ".join(
        "%s %s" % kv for kv in sorted(rates.SPAN_POLICY.items())))
    check_pairs()
    check_heavy_alias()
    if failures:
        print("%d checks failed: %s" % (len(failures), ", ".join(failures)))
        print("TEST FAILED")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
