"""Checks of the span tests and the alias predictor"""

import math
import sys

import numpy as np

from . import channel, core, rates
from . import fields as fd
from .selfcheck import Checks
from .vectors import auto_fp_shift, default_desc

KEY = rates.KEY
MODES = {0: "class amplitudes as read", 1: "first-order sidelobes removed",
         2: "first order, mean second order restored"}
LEGIT_SEED = 13

# Confine the MF taps to 6 to 9, as SPAN_EN requires
TAPS = channel.reach_taps(channel.mf_taps())
LEGIT_FRAMES = 45
check = Checks(60)


def heavy_alias_desc(seed):
    """Spacing 4, W = 512, one segment of 1,024 pulses, register placement."""
    return default_desc(SPACING=0, NSEG=0, WINDOW=512, SEG_LEN0=1024, PLACE=0,
                        FP_SHIFT=auto_fp_shift(1024), SB_SPAN=7, PLACE_LAG=108, SEED=seed)


def run(desc, frame, span=None):
    """Record and model values of one frame, with the span fields last when given."""
    taps = TAPS
    tpl0, tpl1 = channel.fit_templates()
    inc, phase = channel.nco_fields(frame)
    desc.update({"NCO_INC": inc, "NCO_PHASE0": phase})
    rates.frame_fields(desc, taps)
    if span is not None:
        desc.update(span, SPAN_EN=1)
    rec, _, _, info = core.run_frame(desc, KEY, taps, tpl0, tpl1, frame.x_i, frame.x_q)
    return rec, info


def span_fields(desc, rec, policy=None):
    """Span-test fields of the study policy for one frame."""
    noise = rates.noise_pe(rates.NOISE_SIGMA, TAPS, desc["MF_SHIFT"],
                           desc["DC_LOG2"])
    pos = core.pulse_positions(desc)[0]
    return rates.span_fields(desc, rec["N"], noise, policy or rates.SPAN_POLICY,
                             int(pos[-1] - pos[0]))


def span_values(desc, rec, info, mode=None, naive=False, policy=None):
    """Unexplained energy in noise deviations at F to F + CHK_SPAN, and the failing lags."""
    count = rec["N"]
    noise = rates.noise_pe(rates.NOISE_SIGMA, TAPS, desc["MF_SHIFT"],
                           desc["DC_LOG2"])
    fields = dict(desc, **span_fields(desc, rec, policy))
    if mode is not None:
        fields["SIDELOBE"] = mode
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
        depth = fields["ALIAS_DEPTH"]
        pairs = core.alias_pairs(info["pos"], info["pol"], info["used"], period, depth)
        corr = core.sequence_correlation(info["pos"], info["pol"], info["used"], period,
                                         2 * depth)
        alias = core.inline_alias(*info["cir"], fields, first, pairs, corr)[0]
    lags = {}
    for k in range(fields["CHK_SPAN"] + 1):
        i = first - info["base"] + k
        lags[k] = {"E": int(info["acc"]["E"][i]), "T_I": int(info["acc"]["T_I"][i]),
                   "T_Q": int(info["acc"]["T_Q"][i]), "ALIAS": alias[k],
                   "SLOPE": core.slope_energy(*info["cir"], fields, first + k)}
    fields.update(PRE_SPAN=0, RECIP=core.recip_field(count),
                  JITTER=core.jitter_field(info["resid"][info["used"]], count))
    fail, _, values = core.checker_span(lags, fields, count)
    scale = 256.0 * count * count * math.sqrt(count) * noise
    return [values[k][0] / scale for k in range(fields["CHK_SPAN"] + 1)], fail


def check_heavy_alias():
    """A +5 dB first path with a +11 dB path 8 samples later at spacing 4."""
    profile = (np.array([0.0, 8.0]), np.array([1.0, 10 ** (6 / 20.0) * 1j]))
    exact = dict(rates.SPAN_POLICY, MARGIN_DB=0.0)
    worst = {mode: [] for mode in MODES}
    naive = []
    for seed in range(6):
        desc = heavy_alias_desc(0x5100 + seed)
        frame = channel.Frame(desc, KEY, np.random.default_rng(seed), snr_db=5.0,
                              path_lag=100.0, profile=profile)
        rec, info = run(desc, frame)
        if rec["STATUS"] != fd.ST_OK:
            check("heavy alias frame %d finds a path" % seed, False)
            continue

        # Compare the predictor with and without the sidelobe removal
        for mode in MODES:
            predicted = span_values(desc, rec, info, mode, policy=exact)[0]
            worst[mode].append(max(abs(v) for v in predicted))
            print("  frame %d, %s, error with the exact noise: %s" % (
                seed, MODES[mode], " ".join("%+6.1f" % v for v in predicted)))
        naive.append(min(span_values(desc, rec, info, naive=True, policy=exact)[0]))
        values, fail = span_values(desc, rec, info)
        check("heavy alias frame %d passes the span tests" % seed, fail == 0,
              "unexplained " + " ".join("%+.1f" % v for v in values))
    for mode in MODES:
        print("  largest predictor error, %s: %.1f deviations" % (MODES[mode], max(worst[mode])))
    check("predictor within 4 deviations on every lag", max(worst[2]) < 4.0,
          "largest %.1f" % max(worst[2]))
    check("without the removal the predictor is off by more than 10", max(worst[0]) > 10.0,
          "largest %.1f" % max(worst[0]))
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
        whole, _ = run(dict(desc), frame, span_fields(desc, rec))
        check("record of frame %d carries the SPAN reason" % seed,
              whole["REASON"] >> core.RSN_SPAN & 1 == 1, "reason %02x" % whole["REASON"])


def check_legitimate():
    """Predictor bias and spread on legitimate frames drawn as the rate study draws them."""
    exact = dict(rates.SPAN_POLICY, MARGIN_DB=0.0)
    values = {(mode, spacing): [] for mode in MODES for spacing in range(3)}
    frames = 0
    for index in range(LEGIT_FRAMES):
        rng = np.random.default_rng([LEGIT_SEED, index])
        desc, ppm, lag = rates.draw_config(rng, rates.CI_PULSES)
        desc["SPACING"] = index % 3
        desc["WINDOW"] = min(desc["WINDOW"], 128 * (4 << desc["SPACING"]))
        desc["SB_SPAN"] = 2 * (4 << desc["SPACING"]) - 1
        snr = float(rng.uniform(*rates.SNR_RANGE))
        frame = channel.Frame(desc, KEY, np.random.default_rng([LEGIT_SEED, index, 1]),
                              snr_db=snr, ppm=ppm, path_lag=lag,
                              profile=channel.multipath_profile(rng))
        rec, info = run(desc, frame)
        first = info["fp"].get("L", -1)
        if rec["STATUS"] != fd.ST_OK or not 0 <= first - info["base"] <= 59:
            continue
        frames += 1
        for mode in MODES:
            values[(mode, desc["SPACING"])].append(span_values(desc, rec, info, mode,
                                                               policy=exact)[0])
    print("  predictor error on %d legitimate frames of seed set %d, F to F + 4, exact noise, "
          "in noise deviations:" % (frames, LEGIT_SEED))
    for spacing in range(3):
        for mode in MODES:
            chosen = np.array(values[(mode, spacing)])
            if not len(chosen):
                continue
            print("    spacing %2d, %-40s mean %+.2f, std %.2f, largest %+.2f, smallest %+.2f "
                  "over %d frames" % (4 << spacing, MODES[mode], chosen.mean(), chosen.std(),
                                      chosen.max(), chosen.min(), len(chosen)))
    check("legitimate frames with a span inside the checker lags", frames >= LEGIT_FRAMES // 2,
          "%d of %d" % (frames, LEGIT_FRAMES))
    for spacing in range(3):
        chosen = np.array(values[(2, spacing)])
        if not len(chosen):
            check("spacing %d has frames" % (4 << spacing), False)
            continue
        check("spacing %2d: predictor bias within 1 deviation" % (4 << spacing),
              abs(chosen.mean()) < 1.0, "mean %+.2f" % chosen.mean())
        check("spacing %2d: predictor spread within 2 deviations" % (4 << spacing),
              chosen.std() < 2.0, "std %.2f" % chosen.std())


def over_counts(desc, rec, info, policy):
    """Over-energy counts at F to F + 4 under a policy, and its OVR_MAX."""
    count = rec["N"]
    fields = dict(span_fields(desc, rec, policy), RECIP=core.recip_field(count))
    used = info["used"]
    pos = info["pos"][used]
    pol = info["pol"][used]
    first = info["fp"]["L"]
    counts = []
    for k in range(5):
        v_i = pol * info["y_i"][pos + first + k]
        v_q = pol * info["y_q"][pos + first + k]
        i = first - info["base"] + k
        counts.append(core.over_count((v_i * v_i + v_q * v_q + 128) >> 8,
                                      int(info["acc"]["T_I"][i]), int(info["acc"]["T_Q"][i]),
                                      count, fields))
    return counts, fields["OVR_MAX"]


def check_over_count():
    """The over-energy count passes a stronger path inside the span and catches a ghost."""
    policy = rates.SPAN_COUNT
    profile = (np.array([0.0, 2.0]), np.array([1.0, 2.0 * 1j]))
    desc = default_desc(SPACING=1, NSEG=0, WINDOW=512, SEG_LEN0=1024, PLACE=0,
                        FP_SHIFT=auto_fp_shift(1024), SB_SPAN=15, PLACE_LAG=108, SEED=0x5300)
    frame = channel.Frame(desc, KEY, np.random.default_rng(3), snr_db=5.0, path_lag=100.0,
                          profile=profile)
    rec, info = run(desc, frame)
    counts, limit = over_counts(desc, rec, info, policy)
    check("stronger path inside the span passes the over-energy count", max(counts) <= limit,
          "counts %s, OVR_MAX %d" % (counts, limit))

    # Put a guessed head at +16 dB one sample ahead of a -5 dB path
    desc = dict(desc, SEED=0x5301)
    frame = channel.Frame(desc, KEY, np.random.default_rng(4), snr_db=-5.0, path_lag=100.0,
                          profile=(np.array([0.0]), np.array([1.0])), attack="cicada",
                          attack_db=16.0, attack_shift=1.0,
                          attack_rng=np.random.default_rng([4, 9]))
    rec, info = run(desc, frame)
    counts, limit = over_counts(desc, rec, info, policy)
    check("guessed head fails the over-energy count alone", max(counts) > limit,
          "counts %s, OVR_MAX %d" % (counts, limit))


def check_pairs():
    """Pair and correlation sums against a direct count, with a gap and a slip left out."""
    desc = default_desc(SPACING=0, NSEG=1, SEG_LEN0=100, SEG_LEN1=80, GAP0=3,
                        DRIFT=channel.ppm_fields(40.0)[0], SEED=77)
    pos, _, _ = core.pulse_positions(desc)
    pol = core.polarities(KEY, 77, len(pos))
    checked = np.ones(len(pos), dtype=bool)
    checked[:7] = False
    pairs = core.alias_pairs(pos, pol, checked, 8, 3)
    corr = core.sequence_correlation(pos, pol, checked, 8, 6)
    offsets = core.alias_offsets(3)

    def partner(p, m):
        return 0 <= p - m < len(pos) and pos[p] - pos[p - m] == 8 * m

    good = True
    for j, m in enumerate(offsets):
        for k, n in enumerate(offsets):
            total = sum(int(pol[p - m] * pol[p - n]) for p in np.nonzero(checked)[0]
                        if partner(p, m) and partner(p, n))
            good &= int(pairs[j, k]) == total
    check("alias pair sums match a direct count", good)
    same = all(int(corr[d + 6]) == sum(int(pol[p] * pol[p - d]) for p in np.nonzero(checked)[0]
                                       if partner(p, d)) for d in range(-6, 7))
    check("sequence correlation matches a direct count", same)
    check("correlation at zero offset is N", int(corr[6]) == int(np.count_nonzero(checked)))
    check("a pulse across the gap has no partner",
          int(pairs[offsets.index(1), offsets.index(1)]) <= 172)


def main():
    print("span test self-test, policy %s" % ", ".join(
        "%s %s" % kv for kv in sorted(rates.SPAN_POLICY.items())), flush=True)
    check_pairs()
    check_heavy_alias()
    check_over_count()
    check_legitimate()
    return check.verdict()


if __name__ == "__main__":
    sys.exit(main())
