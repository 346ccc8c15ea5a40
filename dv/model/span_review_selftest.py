"""Span test review cases"""

import math
import sys

import numpy as np

from . import channel, core, rates, verify
from . import fields as fd
from .selfcheck import Checks
from .vectors import auto_fp_shift, default_desc

KEY = rates.KEY
TAPS = channel.reach_taps(channel.mf_taps())
check = Checks(66)


def job(spacing, lengths, window=512, place_lag=108, seed=0x6100, **extra):
    """One register-placed job of the given segment lengths."""
    segments = {"SEG_LEN%d" % k: v for k, v in enumerate(lengths)}
    count = sum(lengths)
    return default_desc(SPACING=spacing, NSEG=len(lengths) - 1, WINDOW=window, PLACE=0,
                        FP_SHIFT=auto_fp_shift(count), SB_SPAN=2 * (4 << spacing) - 1,
                        PLACE_LAG=place_lag, SEED=seed, **dict(segments, **extra))


def noise_of(desc):
    return rates.noise_pe(rates.NOISE_SIGMA, TAPS, desc["MF_SHIFT"], desc["DC_LOG2"])


def host_fields(desc, policy=None, verify_build=False):
    """Span fields of the measured policy for a job, from the exact noise."""
    pos = core.pulse_positions(desc)[0]
    count = fd.span_checked(desc)
    return rates.span_fields(desc, count, noise_of(desc), policy or rates.SPAN_POLICY,
                             int(pos[-1] - pos[0]), verify_build)


def run(desc, frame, span=True, nco=None, after=None):
    """Record and model values of one frame, with the host's span fields when span is set.

    after holds fields that replace the host's.
    """
    tpl0, tpl1 = channel.fit_templates()
    inc, phase = channel.nco_fields(frame) if nco is None else nco
    desc.update({"NCO_INC": inc, "NCO_PHASE0": phase})
    rates.frame_fields(desc, TAPS)
    desc.update(dict(rates.host_policy(rates.NOISE_SIGMA, TAPS, desc["MF_SHIFT"],
                                       fd.span_checked(desc), desc["DC_LOG2"],
                                       dict(rates.POLICY, **rates.SPAN_POLICY["F_CHANGE"]))))
    if span:
        desc.update(host_fields(desc))
    desc.update(after or {})
    rec, _, metrics, info = core.run_frame(desc, KEY, TAPS, tpl0, tpl1, frame.x_i, frame.x_q)
    return rec, metrics, info


def bits(rec):
    names = {fd.RSN_SPAN: "SPAN", fd.RSN_PRE: "PRE", fd.RSN_WEAK: "WEAK",
             fd.RSN_OUTSIDE: "OUTSIDE", fd.RSN_EARLY: "EARLY", fd.RSN_NO_PATH: "NO_PATH"}
    reason = rec.get("REASON", 0)
    return "reason %03x %s" % (reason, " ".join(n for b, n in sorted(names.items())
                                                 if reason >> b & 1) or "clear")


def span_failed(rec):
    return rec.get("STATUS") == fd.ST_OK and rec["REASON"] & rates.SPAN_BITS != 0


def span_clear(rec):
    return rec.get("STATUS") == fd.ST_OK and rec["REASON"] == 0


def deviations(desc, metrics, count):
    """U less its limit at every tested lag, in noise deviations, from the metrics beats."""
    scale = 256.0 * count * count * math.sqrt(count) * noise_of(desc)
    beats = [b for b in metrics[128:-1] if b != 1 << 63]
    values = [(b - (1 << 64) if b >> 63 else b) / scale for b in beats]
    return " ".join("%+.1f" % v for v in values)


def check_before_first_path():
    """A guessed head ahead of F, where the twin reports a later, stronger path."""
    profile = (np.array([0.0, 6.0]), np.array([1.0, 10 ** (17 / 20.0) * 1j]))
    caught = 0
    clean = 0
    for seed in range(4):
        desc = job(1, [1024], seed=0x6200 + seed)
        common = dict(snr_db=-12.0, path_lag=100.0, profile=profile)
        twin = channel.Frame(desc, KEY, np.random.default_rng([seed, 1]), **common)
        attacked = channel.Frame(desc, KEY, np.random.default_rng([seed, 1]), attack="edlc",
                                 attack_db=10.0, attack_shift=6.0, edlc_variant="raised",
                                 commit_raise=1.0, attack_taps=TAPS,
                                 attack_rng=np.random.default_rng([seed, 9]), **common)
        rec_twin, _, _ = run(dict(desc), twin)
        rec, metrics, _ = run(dict(desc), attacked)
        moved = (rec_twin.get("FP_Q6", 0) - rec.get("FP_Q6", 0)) / 64.0
        print("  frame %d: twin first path %.2f, attacked %.2f, moved %.2f, attacked %s, "
              "U less limit %s" % (seed, rec_twin.get("FP_Q6", 0) / 64.0,
                                   rec.get("FP_Q6", 0) / 64.0, moved, bits(rec),
                                   deviations(desc, metrics, rec.get("N", 1))))
        caught += int(span_failed(rec) and rec["REASON"] >> fd.RSN_PRE & 1 == 1)
        clean += int(span_clear(rec_twin))
    check("guessed head ahead of F fails the earlier lags", caught == 4, "%d of 4" % caught)
    check("clean twins pass", clean == 4, "%d of 4" % clean)


def float_centre(info, desc, first):
    """Sidelobe-free amplitude energy at F from an exact floating-point solve."""
    period = fd.spacing_samples(desc)
    depth = desc["ALIAS_DEPTH"]
    count = int(np.count_nonzero(info["used"]))
    corr = core.sequence_correlation(info["pos"], info["pol"], info["used"], period, 2 * depth)
    cir = (info["cir"][0] + 1j * info["cir"][1]).astype(np.complex128)
    size = 2 * depth + 1
    x = np.zeros(size, dtype=np.complex128)
    matrix = count * np.eye(size)
    inside = [0 <= first + m * period < len(cir) for m in range(-depth, depth + 1)]
    for j, m in enumerate(range(-depth, depth + 1)):
        if inside[j]:
            x[j] = cir[first + m * period]
        for k in range(size):
            if j != k and inside[j] and inside[k]:
                matrix[j, k] = corr[k - j + 2 * depth]
    g = count * np.linalg.solve(matrix, x)
    return abs(g[depth]) ** 2


def check_delayed_copies():
    """Late copies with the true polarity put sidelobes ahead of the true path."""
    delays = np.array([0.0, 11.0, 19.0, 27.0, 35.0, 43.0])
    for count in (128, 64):
        found = 0
        weak = 0
        caught = 0
        for seed in range(300):
            rng = np.random.default_rng([seed, 3])
            gains = np.concatenate([[1.0], 10 ** (rng.uniform(11, 12, 5) / 20.0)
                                    * np.exp(2j * math.pi * rng.random(5))])
            desc = job(0, [count], seed=0x6300 + seed)
            frame = channel.Frame(desc, KEY, np.random.default_rng([seed, 1]), snr_db=-5.0,
                                  path_lag=100.0, profile=(delays, gains))
            rec, _, info = run(desc, frame)
            if rec.get("STATUS") != fd.ST_OK:
                continue
            ahead = 100.0 + channel.MF_CENTRE - rec["FP_Q6"] / 64.0
            if ahead < rates.MOVE_LEAST:
                continue
            found += 1
            exact = float_centre(info, desc, info["fp"]["L"]) / 4.0 ** desc["FP_SHIFT"]
            print("  N %d, frame %d: first path %.2f samples ahead, sidelobe-free energy at F "
                  "%.3f of THR by a floating-point solve, %s" % (
                      count, seed, ahead, exact / rec["THR"], bits(rec)))
            weak += rec["REASON"] >> fd.RSN_WEAK & 1
            caught += int(span_failed(rec))
        check("N %d: delayed-copy frames with F ahead of the true path found" % count,
              found >= 3, "%d in 300 seeds" % found)
        check("N %d: every such frame fails the span tests" % count, caught == found,
              "%d of %d, %d by the weak first path" % (caught, found, weak))
        if count == 128:
            check("N 128: every such frame fails its weak first path", weak == found,
                  "%d of %d" % (weak, found))

    # Pass a legitimate first path with a stronger path later in its class
    desc = job(0, [128], seed=0x6390)
    profile = (np.array([0.0, 16.0]), np.array([1.0, 10 ** (6 / 20.0) * 1j]))
    good = 0
    for seed in range(4):
        frame = channel.Frame(desc, KEY, np.random.default_rng([seed, 5]), snr_db=5.0,
                              path_lag=100.0, profile=profile)
        rec, _, _ = run(dict(desc), frame)
        good += int(span_clear(rec))
        print("  legitimate strong-path frame %d: %s" % (seed, bits(rec)))
    check("legitimate strong-path frames pass", good == 4, "%d of 4" % good)


def check_verify_candidate():
    """Verify build: the host's candidate must carry coherent energy near its threshold."""
    desc = job(1, [1024], place_lag=100, seed=0x6400, EARLY_EN=1)
    frame = channel.Frame(desc, KEY, np.random.default_rng(7), snr_db=-5.0, path_lag=100.0,
                          profile=(np.array([0.0]), np.array([1.0])))
    inc, phase = channel.nco_fields(frame)
    desc.update({"NCO_INC": inc, "NCO_PHASE0": phase})
    rates.frame_fields(desc, TAPS)
    desc.update(host_fields(desc, verify_build=True))
    count = fd.span_checked(desc)
    level = core.coh_value(desc["COH_MIN"])
    expected = rates.FP_POLICY["THR_FACTOR"] / 16.0 * noise_of(desc) * 10 ** (
        -rates.SPAN_POLICY["COH_MARGIN_DB"] / 10.0)
    check("COH_MIN holds the host's threshold less the margin", abs(level / expected - 1) < 0.01,
          "%d against %.1f pe" % (level, expected))
    check("verify descriptor with the span tests is valid", verify.validate(desc))
    results = {}
    for name, lag in (("true path", 107), ("noise", 60)):
        placed = dict(desc, PLACE_LAG=lag)
        rec, _, _ = verify.run_job(placed, KEY, TAPS, frame.x_i, frame.x_q)
        results[name] = rec
        print("  candidate on the %s at lag %d: %s" % (name, lag, bits(rec)))
    check("candidate on noise fails", results["noise"]["REASON"] >> fd.RSN_WEAK & 1 == 1)
    check("candidate on the true path keeps WEAK clear",
          results["true path"]["REASON"] >> fd.RSN_WEAK & 1 == 0)


def tail_free(desc, rec, info):
    """Failing tested lags when the class lags past the depth are left out."""
    fields = dict(desc, RECIP=core.recip_field(rec["N"]),
                  JITTER=core.jitter_field(info["resid"][info["used"]], rec["N"]))
    period = fd.spacing_samples(desc)
    pairs = core.alias_pairs(info["pos"], info["pol"], info["used"], period,
                             desc["ALIAS_DEPTH"])
    corr = core.sequence_correlation(info["pos"], info["pol"], info["used"], period,
                                     2 * desc["ALIAS_DEPTH"])
    first = info["fp"]["L"]
    offsets = core.span_offsets(desc)
    alias, _ = core.inline_alias(*info["cir"], fields, first, pairs, corr, offsets)
    lags = {}
    for k, value in zip(offsets, alias):
        i = first - info["base"] + k
        lags[k] = {"E": int(info["acc"]["E"][i]), "T_I": int(info["acc"]["T_I"][i]),
                   "T_Q": int(info["acc"]["T_Q"][i]), "ALIAS": value,
                   "SLOPE": core.slope_energy(*info["cir"], desc, first + k)}
    fail_span, fail_pre, _ = core.checker_span(lags, fields, rec["N"])
    return fail_span | fail_pre


def check_far_paths():
    """A path past the predictor's depth is explained by the class tail."""
    cases = [(0, [4096], 72.0, -6.0), (0, [4096], 72.0, -3.0),
             (0, [4096] * 4, 72.0, -6.0), (0, [4096] * 4, 72.0, -3.0),
             (1, [4096], 80.0, -3.0)]
    for spacing, lengths, delay, power in cases:
        desc = job(spacing, lengths, seed=0x6500 + int(delay) + len(lengths))
        profile = (np.array([0.0, delay]), np.array([1.0, 10 ** (power / 20.0) * 1j]))
        frame = channel.Frame(desc, KEY, np.random.default_rng(11), snr_db=5.0,
                              path_lag=100.0, profile=profile, tail=128)
        rec, metrics, info = run(desc, frame)
        name = "spacing %d, N %d, %+.0f dB path %.0f samples later" % (
            4 << spacing, sum(lengths), power, delay)
        without = tail_free(desc, rec, info) if rec.get("STATUS") == fd.ST_OK else 0
        check(name + " passes", span_clear(rec),
              "%s, U less limit %s" % (bits(rec), deviations(desc, metrics, rec.get("N", 1))))
        check(name + ", without the tail, fails", without != 0, "lags %03x" % without)


def check_residual_carrier():
    """A 60 ppb residual carrier and drift error with a stronger path inside the span."""
    profile = (np.array([0.0, 2.0]), np.array([1.0, 2.0 * 1j]))
    shares = {}
    for residual in (0.0, 0.06):
        desc = job(1, [4096] * 4, seed=0x6600)
        ppm = 12.0
        desc["DRIFT"] = channel.ppm_fields(ppm - residual)[0]
        frame = channel.Frame(desc, KEY, np.random.default_rng(12), snr_db=5.0, ppm=ppm,
                              path_lag=100.0, profile=profile)
        frame_inc, phase = channel.nco_fields(frame)
        inc = channel.ppm_fields(ppm - residual)[1]
        rec, metrics, info = run(desc, frame, nco=(inc, phase))

        # Keep the unexplained share of the coherent energy at F to F + 4
        shares[residual] = []
        for k in range(5):
            i = info["fp"]["L"] - info["base"] + k
            coherent = (float(info["acc"]["T_I"][i]) ** 2 + float(info["acc"]["T_Q"][i]) ** 2) \
                / (256.0 * rec["N"])
            left = float(info["acc"]["E"][i]) - coherent - rec["N"] * noise_of(desc)
            shares[residual].append(left / coherent)
        check("N 16384, %.0f ppb residual, stronger path in the span passes" % (
            residual * 1000), span_clear(rec),
            "%s, UEX_REL %d, U less limit %s" % (bits(rec), desc["UEX_REL"],
                                                 deviations(desc, metrics, rec.get("N", 1))))

    # Compare UEX_REL with the loss of a direct sum over the pulse positions
    pos = core.pulse_positions(desc)[0]
    phase = 2 * math.pi * rates.SPAN_RESIDUAL_PPB * 1e-9 * channel.CARRIER / \
        channel.SAMPLE_RATE * pos
    kept = abs(np.mean(np.exp(1j * phase))) ** 2
    loss = (1 - kept) / kept
    direct = rates.RESIDUAL_GAIN * loss
    field = desc["UEX_REL"] / float(1 << core.REL_FRACTION)
    rise = [b - a for a, b in zip(shares[0.0], shares[0.06])]
    print("  unexplained share added by 60 ppb at F to F + 4: %s, %.2f to %.2f times the "
          "linear-phase loss %.4f" % (" ".join("%.4f" % v for v in rise), min(rise) / loss,
                                       max(rise) / loss, loss))
    check("raised loss covers the share that 60 ppb adds at every lag", max(rise) <= direct,
          "largest %.4f, raised loss %.4f" % (max(rise), direct))
    spread = rates.JITTER_GAIN * rates.residual_spread(desc)
    wanted = min(direct + spread, 255.0 / (1 << core.REL_FRACTION))
    check("UEX_REL holds the raised loss of a direct sum and the residual spread share",
          wanted <= field <= wanted + 2.0 / (1 << core.REL_FRACTION),
          "%.4f against %.4f (loss %.4f, spread share %.4f)" % (field, wanted, direct, spread))


def check_floor():
    """A noise-free frame leaves less unexplained energy than the floor of the relative term."""
    desc = job(1, [1024], seed=0x6700)
    profile = (np.array([0.0, 3.0]), np.array([1.0, 0.7j]))
    amplitude = math.sqrt(10 ** 0.5 * 2 * rates.NOISE_SIGMA ** 2 / channel.PULSE_ENERGY)
    frame = channel.Frame(desc, KEY, np.random.default_rng(13), amplitude=amplitude,
                          path_lag=100.0, profile=profile, noise_sigma=0.0)
    rec, _, info = run(desc, frame)
    acc = info["acc"]
    first = info["fp"]["L"]
    worst = 0.0
    for k in range(5):
        i = first - info["base"] + k
        e = float(acc["E"][i])
        coherent = (float(acc["T_I"][i]) ** 2 + float(acc["T_Q"][i]) ** 2) / (256.0 * rec["N"])
        worst = max(worst, (e - coherent) / coherent)
    floor = core.REL_FLOOR / float(1 << core.REL_FRACTION)
    check("noise-free frame: unexplained share below the relative floor", worst < floor,
          "largest %.4f, floor %.4f" % (worst, floor))
    check("noise-free frame passes", span_clear(rec), bits(rec))


def check_depth_bound():
    """At N = 64 and spacing 4 the bounded depth keeps the one-pass removal accurate."""
    errors = {}
    for depth in (8, 4):
        worst = []
        for seed in range(8):
            desc = job(0, [64], seed=0x6800 + seed)
            profile = (np.array([0.0, 3.0]), np.array([1.0, 10 ** (15 / 20.0) * 1j]))
            frame = channel.Frame(desc, KEY, np.random.default_rng([seed, 2]), snr_db=0.0,
                                  path_lag=100.0, profile=profile)
            rec, _, info = run(desc, frame, span=False)
            if rec.get("STATUS") != fd.ST_OK:
                continue
            count = rec["N"]
            period = fd.spacing_samples(desc)
            fields = dict(desc, ALIAS_DEPTH=depth, CHK_SPAN=4, RECIP=core.recip_field(count))
            pairs = core.alias_pairs(info["pos"], info["pol"], info["used"], period, depth)
            corr = core.sequence_correlation(info["pos"], info["pol"], info["used"], period,
                                             2 * depth)
            first = info["fp"]["L"]
            alias, _ = core.inline_alias(*info["cir"], fields, first, pairs, corr)
            cir = (info["cir"][0] + 1j * info["cir"][1]).astype(np.complex128)
            scale = 256.0 * count * count * math.sqrt(count) * noise_of(desc)
            for k in range(5):
                exact = rates.host_alias(cir, first + k, pairs, corr, period, depth, count)
                worst.append((alias[k] - exact) / scale)
        errors[depth] = np.array(worst)
        print("  depth %d: predictor less the exact solve, in noise deviations: smallest %+.2f, "
              "largest %+.2f over %d lags" % (depth, errors[depth].min(), errors[depth].max(),
                                              len(worst)))
    check("depth bound of N = 64 is 4", fd.depth_limit(job(0, [64])) == 4)
    check("bounded depth over-subtracts by at most 4 deviations", errors[4].max() <= 4.0,
          "largest %+.2f" % errors[4].max())
    check("bounded depth under-predicts by at most 4 deviations", errors[4].min() >= -4.0,
          "smallest %+.2f" % errors[4].min())


def check_widths():
    """Saturated amplitudes, JITTER and terms past their widths."""
    count = 16384
    desc = dict(job(1, [4096] * 4), UEX_THR=core.expl_encode(1000), UEX_GAIN=0, UEX_REL=0)
    fail, _, _ = core.span_lag(0, 0, 0, count, 1 << (core.ALIAS_BITS - 1), 0, 0, 0, 1000, desc)
    check("an alias past its width fails the lag", fail)
    fail, _, _ = core.span_lag(0, 0, 0, count, -(1 << (core.ALIAS_BITS - 1)) - 1, 0, 0, 0,
                               1000, desc)
    check("a negative alias past its width fails the lag", fail)
    fail, _, _ = core.span_lag(0, 0, 0, count, 0, (1 << 40), core.JITTER_MAX, 0, 1000, desc)
    check("a timing term within its width does not fail an empty lag", not fail)

    # Saturate the sidelobe-free amplitudes to 18 bits
    size = 5
    x = np.full(size, core.AMP_LIMIT - 1, dtype=np.int64)
    corr = np.array([-64, -64, -64, -64, 64, -64, -64, -64, -64], dtype=np.int64)
    h_i, _ = core.remove_sidelobes(x, x, np.ones(size, dtype=bool), corr,
                                   core.recip_field(64))
    check("sidelobe-free amplitudes saturate at 18 bits", int(h_i.max()) == core.AMP_LIMIT - 1,
          "largest %d" % int(h_i.max()))

    # Form JITTER against the floating-point spread and saturate it
    rng = np.random.default_rng(3)
    resid = rng.integers(-(1 << 29), 1 << 29, 1000)
    exact = 256.0 * float(np.sum((resid / 2.0 ** 30 - np.mean(resid / 2.0 ** 30)) ** 2))
    formed = core.jitter_field(resid, len(resid))
    check("JITTER within 1 LSB of 256 times the spread", abs(formed - exact) <= 1.5,
          "%d against %.1f" % (formed, exact))
    huge = np.tile([-(1 << 29), (1 << 29) - 1], 1 << 18)
    check("JITTER saturates", core.jitter_field(huge, len(huge)) == core.JITTER_MAX)

    # Form RECIP as the exact rounded reciprocal for every N
    bad = [n for n in range(64, 16385)
           if core.recip_field(n) != int(math.floor(2.0 ** (14 + n.bit_length()) / n + 0.5))
           or core.recip_field(n) >> 16]
    check("RECIP is the rounded reciprocal in 16 bits for N 64 to 16384", not bad,
          "%d mismatches" % len(bad))


def check_validation():
    """One descriptor per rule of the span fields."""
    desc = job(1, [1024], PRE_OFFSET=24, EARLY_SPAN=4)
    desc.update(host_fields(desc))
    check("span descriptor with confined taps is valid", fd.validate(desc, taps=TAPS))
    check("span descriptor with the span tests off and full taps is valid",
          fd.validate(dict(desc, SPAN_EN=0), taps=channel.mf_taps()))
    rules = [
        ("full MF taps", {}, channel.mf_taps(), False),
        ("CHK_SPAN 5", {"CHK_SPAN": 5}, TAPS, False),
        ("PRE_SPAN 11", {"PRE_SPAN": 11, "PRE_OFFSET": 32}, TAPS, False),
        ("PRE_SPAN above PRE_OFFSET", {"PRE_SPAN": 10, "PRE_OFFSET": 8, "EARLY_SPAN": 4},
         TAPS, False),
        ("UEX_THR 0", {"UEX_THR": 0}, TAPS, False),
        ("PRE_SCALE 0 with earlier lags", {"PRE_SCALE": 0}, TAPS, False),
        ("EXPL_3 exponent 22", {"EXPL_3": 22 << 11 | 5}, TAPS, False),
        ("EXPL_PRE exponent 22", {"EXPL_PRE": 22 << 11 | 5}, TAPS, False),
        ("UEX_THR exponent 22", {"UEX_THR": 22 << 11 | 5}, TAPS, False),
        ("COH_MIN exponent 25", {"COH_MIN": 25 << 7 | 5}, TAPS, False),
        ("ALIAS_DEPTH 9", {"ALIAS_DEPTH": 9}, TAPS, False),
    ]
    for name, change, taps, valid in rules:
        check("INVALID: " + name, fd.validate(dict(desc, **change), taps=taps) == valid)
    check("ALIAS_DEPTH 4 at N = 64 is valid",
          fd.validate(dict(desc, ALIAS_DEPTH=4, SEG_LEN0=64), taps=TAPS))
    check("ALIAS_DEPTH 5 at N = 64 is INVALID",
          not fd.validate(dict(desc, ALIAS_DEPTH=5, SEG_LEN0=64), taps=TAPS))

    # Verify build rules
    vdesc = dict(job(1, [1024], EARLY_EN=1), **host_fields(job(1, [1024]), verify_build=True))
    check("verify span descriptor is valid", fd.validate(vdesc, True, TAPS))
    for name, change in (("ALIAS_DEPTH not 0", {"ALIAS_DEPTH": 2}),
                         ("SLF_FRAC not 0", {"SLF_FRAC": 8}),
                         ("COH_MIN 0", {"COH_MIN": 0})):
        check("INVALID in the verify build: " + name,
              not fd.validate(dict(vdesc, **change), True, TAPS))

    # Run an INVALID job through the sequencer model
    check("an inline job with UEX_THR 0 is refused by the model's validation",
          not fd.validate(dict(desc, UEX_THR=0)))


def check_outside():
    """Span lags past the 64 checked lags end as OUTSIDE, and earlier lags stop at the first."""
    profile = (np.array([0.0]), np.array([1.0]))
    for name, place_lag, pre_offset in (("after", 104, 60), ("before", 112, 10)):
        desc = job(1, [256], place_lag=place_lag, seed=0x6900)
        frame = channel.Frame(desc, KEY, np.random.default_rng(17), snr_db=5.0, path_lag=100.0,
                              profile=profile)
        rec, metrics, info = run(desc, frame, after={"PRE_OFFSET": pre_offset,
                                                     "EARLY_SPAN": 0})
        index = info["fp"]["L"] - info["base"]
        check("descriptor with F at B + %d is valid" % index, fd.validate(desc, taps=TAPS))
        if name == "after":
            check("span lags after the checked lags (F at B + %d) end as OUTSIDE" % index,
                  rec.get("STATUS") == fd.ST_OK and rec["REASON"] == 1 << fd.RSN_OUTSIDE
                  and rec["PASS"] == 0 and len(metrics) == 128, bits(rec))
        else:
            beats = metrics[128:]
            left = desc["PRE_SPAN"] - index
            check("earlier lags before the checked lags (F at B + %d) are left out" % index,
                  rec.get("STATUS") == fd.ST_OK and rec["REASON"] == 0
                  and len(beats) == desc["PRE_SPAN"] + desc["CHK_SPAN"] + 2
                  and beats[:left] == [1 << 63] * left and (1 << 63) not in beats[left:-1],
                  "%s, %d span beats" % (bits(rec), len(beats)))


def main():
    print("span test review cases, policy %s" % ", ".join(
        "%s %s" % kv for kv in sorted(rates.SPAN_POLICY.items())), flush=True)
    check_validation()
    check_widths()
    check_outside()
    check_floor()
    check_verify_candidate()
    check_depth_bound()
    check_before_first_path()
    check_delayed_copies()
    check_far_paths()
    check_residual_carrier()
    return check.verdict()


if __name__ == "__main__":
    sys.exit(main())
