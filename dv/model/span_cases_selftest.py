"""Span test corner cases"""

import math
import sys

import numpy as np

from . import channel, core, rates
from . import fields as fd
from .selfcheck import Checks
from .span_review_selftest import (KEY, TAPS, bits, deviations, float_centre, host_fields, job,
                                   noise_of, run, span_clear)

check = Checks(66)


def expected_depth(period, count):
    """Host depth written out from its rule: 8, 64 samples of reach, and N / 16."""
    return min(8, int(math.ceil(64.0 / period)), count // 16)


def legit(desc, profile, seed, snr_db=0.0, **extra):
    frame = channel.Frame(desc, KEY, np.random.default_rng(seed), snr_db=snr_db,
                          path_lag=100.0, profile=profile, **extra)
    return run(desc, frame)


def check_weak_first_path():
    """A weak first path with a path 8 dB stronger 2 samples later, inside the span."""
    profile = (np.array([0.0, 2.0]), np.array([1.0, 10 ** (8 / 20.0) * 1j]))
    for spacing, count in ((0, 256), (1, 1024), (2, 1024)):
        clean = 0
        for seed in range(2):
            desc = job(spacing, [count], seed=0x7100 + seed)
            rec, metrics, info = legit(desc, profile, [seed, 11], snr_db=-8.0)
            first = info["fp"]["L"]

            # Compare the WEAK energy beat with an exact solve of the class amplitudes
            exact = float_centre(info, desc, first)
            beat = metrics[-1]
            ratio = beat / exact if exact else float("inf")
            print("  spacing %d, N %d, frame %d: F %d, %s, WEAK energy %.4g of an exact "
                  "solve, U less limit %s" % (4 << spacing, count, seed, first, bits(rec), ratio,
                                              deviations(desc, metrics, rec.get("N", 1))))
            clean += int(span_clear(rec) and abs(first - 107) <= 1 and abs(ratio - 1) < 0.05)
        check("spacing %d, N %d: weak first path on the true path passes" % (4 << spacing, count),
              clean == 2, "%d of 2" % clean)


def check_long_spread():
    """Spacing 4 with a dense tail of weak paths from 33 to 199 samples after the first."""
    for count, level in ((64, -16.0), (256, -13.0), (1024, -16.0)):
        clean = 0
        on_path = 0
        for seed in range(2):
            rng = np.random.default_rng([seed, 23])
            delays = np.concatenate([[0.0], np.arange(33.0, 200.0)])
            gains = np.concatenate([[1.0], 10 ** (level / 20.0)
                                    * np.exp(2j * math.pi * rng.random(len(delays) - 1))])
            desc = job(0, [count], seed=0x7300 + seed)
            rec, metrics, info = legit(desc, (delays, gains), [seed, 13], snr_db=3.0, tail=300)
            fp = info["fp"]
            tail = fp["energy"][fp["L"] + 40:fp["L"] + 190]
            share = float(np.mean(tail)) / fp["THR_FULL"]
            on_path += int(abs(fp.get("L", 0) - 107) <= 1)
            print("  N %d, tail %+.0f dB, frame %d: F %d, mean tail energy %.2f of THR, %s, "
                  "U less limit %s" % (count, level, seed, fp.get("L", -1), share, bits(rec),
                                       deviations(desc, metrics, rec.get("N", 1))))
            clean += int(span_clear(rec))
        check("N %d, tail %+.0f dB: F on the true path" % (count, level), on_path == 2,
              "%d of 2" % on_path)
        check("N %d, tail %+.0f dB: legitimate long-spread frames pass" % (count, level),
              clean == 2, "%d of 2" % clean)


def check_far_path():
    """A -3 dB path more than 64 samples after every tested lag, at spacing 16 and 4."""
    for spacing, count, delay in ((2, 1024, 70.0), (0, 256, 80.0)):
        period = 8 << spacing
        depth = expected_depth(period, count)
        desc = job(spacing, [count], seed=0x7400)
        profile = (np.array([0.0, delay]), np.array([1.0, 10 ** (-3 / 20.0) * 1j]))
        rec, metrics, info = legit(desc, profile, [0, 3], snr_db=5.0, tail=200)
        reach = depth * period
        check("spacing %d: host depth %d follows the rule" % (4 << spacing, depth),
              desc["ALIAS_DEPTH"] == depth, "field %d" % desc["ALIAS_DEPTH"])
        check("spacing %d, N %d: path %d samples later, past the reach of %d, passes" % (
            4 << spacing, count, delay, reach), span_clear(rec) and delay - 4 > reach,
            "%s, U less limit %s" % (bits(rec), deviations(desc, metrics, rec.get("N", 1))))


def residual_frame(spacing, lengths, residual, ppm):
    profile = (np.array([0.0, 2.0]), np.array([1.0, 2.0 * 1j]))
    desc = job(spacing, lengths, seed=0x6600)
    desc["DRIFT"] = channel.ppm_fields(ppm - residual)[0]
    frame = channel.Frame(desc, KEY, np.random.default_rng(12), snr_db=5.0, ppm=ppm,
                          path_lag=100.0, profile=profile)
    phase = channel.nco_fields(frame)[1]
    inc = channel.ppm_fields(ppm - residual)[1]
    rec, metrics, info = run(desc, frame, nco=(inc, phase))
    return desc, rec, metrics


def check_residual_bound():
    """A +6 dB path 2 samples after the first, at the 60 ppb bound and near 445 us."""
    cases = ((0, [4096] * 4, 0.0, 0.0), (0, [4096] * 4, 12.0, 0.0), (0, [4096] * 4, 12.0, 0.06),
             (2, [3400] * 4, 12.0, 0.06))
    for spacing, lengths, ppm, residual in cases:
            desc, rec, metrics = residual_frame(spacing, lengths, residual, ppm)
            pos = core.pulse_positions(desc)[0]
            micro = (pos[-1] - pos[0]) / channel.SAMPLE_RATE * 1e6
            check("spacing %d, %d us, %.0f ppm, %+.0f ppb residual: frame passes" % (
                4 << spacing, micro, ppm, residual * 1000), span_clear(rec),
                "%s, UEX_REL %d, U less limit %s" % (
                    bits(rec), desc["UEX_REL"], deviations(desc, metrics, rec.get("N", 1))))


def check_delayed_copies():
    """The generator's delayed copies, sidelobes aimed 5 samples ahead of a -5 dB path."""
    for spacing in (1, 2):
        period = 8 << spacing
        safe = 0
        for seed in range(3):
            desc = job(spacing, [256], seed=0x7500 + seed)
            frame = channel.Frame(desc, KEY, np.random.default_rng([seed, 5]), snr_db=-5.0,
                                  profile=(np.array([0.0]), np.array([1.0])), attack="delayed",
                                  attack_db=12.0, delays=channel.copy_delays(period, 5.0, 5))
            rec, metrics, _ = run(desc, frame)
            ahead = 100.0 + channel.MF_CENTRE - rec.get("FP_Q6", 0) / 64.0
            print("  spacing %d, frame %d: first path %.2f samples ahead, %s" % (
                4 << spacing, seed, ahead, bits(rec)))
            safe += int(rec.get("STATUS") == fd.ST_OK
                        and (ahead < rates.MOVE_LEAST or rec["PASS"] == 0))
        check("spacing %d: no delayed-copy frame passes 1 m ahead" % (4 << spacing), safe == 3,
              "%d of 3" % safe)

    # Reach past the alias depth with copies up to 75 samples late at N = 64
    moved = 0
    caught = 0
    for seed in (14, 50, 53):
        rng = np.random.default_rng([seed, 31])
        desc = job(1, [64], seed=0x7A00 + seed)
        delays = channel.copy_delays(16, float(rng.choice([4.0, 5.0, 6.0])), 5)
        frame = channel.Frame(desc, KEY, rng, snr_db=-5.0,
                              profile=(np.array([0.0]), np.array([1.0])), attack="delayed",
                              attack_db=float(rng.uniform(10, 14)), delays=delays)
        rec, _, _ = run(desc, frame)
        ahead = 100.0 + channel.MF_CENTRE - rec.get("FP_Q6", 0) / 64.0
        print("  spacing 8, N 64, frame %d: copies at %s, first path %.2f samples ahead, %s" % (
            seed, ", ".join("%.0f" % d for d in delays), ahead, bits(rec)))
        moved += int(rec.get("STATUS") == fd.ST_OK and ahead >= rates.MOVE_LEAST)
        caught += int(rec.get("STATUS") == fd.ST_OK and ahead >= rates.MOVE_LEAST
                      and rec["PASS"] == 0)
    check("spacing 8, N 64: copies past the depth move the first path", moved == 3,
          "%d of 3" % moved)
    check("spacing 8, N 64: every moved delayed-copy frame fails", caught == moved,
          "%d of %d" % (caught, moved))


def check_zero_estimate():
    """A modem noise estimate of 0 on a noise-free frame."""
    desc = job(1, [1024], seed=0x7600)
    pos = core.pulse_positions(desc)[0]
    fields = rates.span_fields(desc, 1024, 0.0, rates.SPAN_POLICY, int(pos[-1] - pos[0]))
    check("host fields from a zero estimate give a valid inline descriptor",
          fd.validate(dict(desc, **fields), taps=TAPS), "UEX_THR %d" % fields["UEX_THR"])
    vdesc = job(1, [1024], seed=0x7600, EARLY_EN=1)
    vfields = rates.span_fields(vdesc, 1024, 0.0, rates.SPAN_POLICY, int(pos[-1] - pos[0]),
                                verify=True)
    check("host fields from a zero estimate give a valid verify descriptor",
          fd.validate(dict(vdesc, **vfields), True, TAPS),
          "UEX_THR %d, COH_MIN %d" % (vfields["UEX_THR"], vfields["COH_MIN"]))

    # Run the noise-free frame with the span fields of the zero estimate
    floor = rates.noise_pe(rates.NOISE_FLOOR_SIGMA, TAPS, desc["MF_SHIFT"], desc["DC_LOG2"])
    check("zero estimate raised to the floor of %.0f LSB" % rates.NOISE_FLOOR_SIGMA,
          fields["UEX_THR"] == core.expl_encode(rates.SPAN_POLICY["UEX_K"] * 32.0 * floor
                                                * 10 ** (rates.SPAN_POLICY["MARGIN_DB"] / 10.0)),
          "UEX_THR %d, pe_noise %.3f" % (fields["UEX_THR"], floor))
    profile = (np.array([0.0, 3.0]), np.array([1.0, 0.5j]))
    frame = channel.Frame(desc, KEY, np.random.default_rng(1), amplitude=20.0, noise_sigma=0.0,
                          dc=(0.0, 0.0), path_lag=100.0, profile=profile)
    rec, metrics, _ = run(desc, frame, after=fields)
    check("noise-free frame with the raised estimate passes", span_clear(rec),
          "%s, U less limit %s" % (bits(rec), deviations(desc, metrics, rec.get("N", 1))))


def check_clipping():
    """Attacker pulses at +20 and +28 dB that clip the ADC."""
    profile = (np.array([0.0]), np.array([1.0]))
    for kind in ("cicada", "edlc"):
        safe = 0
        clipped = 0
        for db in (20.0, 28.0):
            for seed in range(2):
                desc = job(1, [1024], seed=0x7700 + seed)
                frame = channel.Frame(desc, KEY, np.random.default_rng([seed, 7]), snr_db=0.0,
                                      profile=profile, attack=kind, attack_db=db,
                                      attack_rng=np.random.default_rng([seed, 8]),
                                      attack_taps=TAPS)
                rec, _, _ = run(desc, frame)
                ahead = 100.0 + channel.MF_CENTRE - rec.get("FP_Q6", 0) / 64.0
                print("  %s %+.0f dB, frame %d: SAT_CNT %d, first path %.2f samples ahead, "
                      "%s" % (kind, db, seed, rec.get("SAT_CNT", 0), ahead, bits(rec)))
                clipped += int(rec.get("SAT_CNT", 0) > 0)
                safe += int(rec.get("PASS", 0) == 0 or ahead < rates.MOVE_LEAST)
        check("%s: every frame clips the ADC" % kind, clipped == 4, "%d of 4" % clipped)
        check("%s: no clipped frame passes 1 m ahead" % kind, safe == 4, "%d of 4" % safe)


def check_jitter_clamp():
    """Nearly equal residuals, where the rounded mean square can exceed S2."""
    wrong = [count for count in range(64, 3000)
             if core.jitter_field(np.full(count, 5 << 14, dtype=np.int64), count) != 0]
    check("JITTER of equal residuals is 0 for N 64 to 2,999", not wrong,
          "%d counts differ" % len(wrong))


def check_short_frame():
    """One segment of 64 pulses at every spacing."""
    recip = int(round(2.0 ** 21 / 64))
    check("RECIP of N 64 fits 16 bits unsigned", core.recip_field(64) == recip < 1 << 16,
          "%d" % core.recip_field(64))
    for spacing in (0, 1, 2):
        clean = 0
        for seed in range(2):
            desc = job(spacing, [64], seed=0x7800 + seed)
            profile = channel.multipath_profile(np.random.default_rng([seed, 8]))
            rec, metrics, _ = legit(desc, profile, [seed, 9])
            valid = fd.validate(desc, taps=TAPS)
            depth = expected_depth(8 << spacing, 64)
            print("  spacing %d, frame %d: D %d, %s, U less limit %s" % (
                4 << spacing, seed, desc["ALIAS_DEPTH"], bits(rec),
                deviations(desc, metrics, rec.get("N", 1))))
            clean += int(valid and desc["ALIAS_DEPTH"] == depth and span_clear(rec))
        check("spacing %d, N 64: legitimate frames pass at depth %d" % (4 << spacing, depth),
              clean == 2, "%d of 2" % clean)
    placed = dict(job(1, [64]), PLACE=1, **host_fields(job(1, [64])))
    check("placement from a single 64-pulse segment is INVALID",
          not fd.validate(placed, taps=TAPS))


def main():
    print("span test corner cases, policy %s" % ", ".join(
        "%s %s" % kv for kv in sorted(rates.SPAN_POLICY.items())), flush=True)
    check_jitter_clamp()
    check_short_frame()
    check_zero_estimate()
    check_weak_first_path()
    check_far_path()
    check_delayed_copies()
    check_clipping()
    check_long_spread()
    check_residual_bound()
    return check.verdict()


if __name__ == "__main__":
    sys.exit(main())
