"""First-path error against the true path delay."""

import argparse
import math
import multiprocessing
import sys
import time

import numpy as np

from . import channel, core, rates
from .vectors import default_desc

SNR_RANGE = (-10.0, 5.0)
SNR_BANDS = (-10, -5, 0, 5)
PULSE_BANDS = (64, 256, 1024, 4096, 16385)

# The MF taps are the pulse sampled at k - 7.5, so a path at delay d peaks at lag d + 7.5
GROUP_DELAY = 7.5

# Peak-relative thresholds and search-back spans of the study. A span of
# None is one lag short of the pulse period, the policy before PK_LOG2.
STUDY_PK = (0, 3, 4, 5, 6)
STUDY_SB = (None, 31, 63)
VARIANTS = tuple(("PK_LOG2 %d, SB_SPAN %s" % (pk, "S - 1" if sb is None else sb),
                  {"PK_LOG2": pk, "SB_SPAN": sb}) for pk in STUDY_PK for sb in STUDY_SB)
BASELINE = "PK_LOG2 0, SB_SPAN S - 1"


def variant_fields(desc, fields):
    """Descriptor fields of one study setting for this job."""
    span = fields["SB_SPAN"]
    if span is None:
        span = 2 * (4 << desc["SPACING"]) - 1
    return dict(desc, PK_LOG2=fields["PK_LOG2"], SB_SPAN=span)


# Weak first path ahead of a strong one: the strong path's per-pulse SNR, the
# delay between them and the steps of the first path's deficit in dB
STRONG_SNR = 5.0
WEAK_DELAY = 6.0
WEAK_DEFICITS = (0, 3, 6, 9, 12, 15, 18, 21, 24)
WEAK_PK = (0, 3, 4, 5, 6)


def final_cir(desc, frame):
    """Final CIR and RESID_Q10 of the bit-exact model."""
    taps = channel.mf_taps()
    pos, resid, segment = core.pulse_positions(desc)
    pol = core.polarities(rates.KEY, desc["SEED"], len(pos))
    span_end = int(pos[-1]) + desc["WINDOW"]
    y_i, y_q, _ = core.front_end(frame.x_i, frame.x_q, desc, taps, span_end)
    used = segment > 0 if desc["PLACE"] else np.ones(len(pos), dtype=bool)
    cir_i = core.correlate(y_i, pos[used], pol[used], desc["WINDOW"])
    cir_q = core.correlate(y_q, pos[used], pol[used], desc["WINDOW"])
    count = int(np.count_nonzero(used))
    return cir_i, cir_q, core.resid_q10(int(resid[used].sum()), count)


def errors(desc, frame, truth, variants):
    """First-path part of TS_Q6 against the true delay, in samples, for each variant."""
    tpl0, tpl1 = channel.fit_templates()
    cir_i, cir_q, resid = final_cir(desc, frame)
    out = []
    for _, fields in variants:
        res = core.first_path(cir_i, cir_q, variant_fields(desc, fields), tpl0, tpl1)
        out.append(None if res["NO_PATH"]
                   else core.q10_to_q6(res["FP_Q10"] - resid) / 64.0 - truth)
    return out


def population_frame(args):
    index, seed, max_pulses = args
    rng = np.random.default_rng([seed, index])
    desc, ppm, lag = rates.draw_config(rng, max_pulses)
    rates.frame_fields(desc, channel.mf_taps())
    snr = float(rng.uniform(*SNR_RANGE))
    frame = channel.Frame(desc, rates.KEY, rng, snr_db=snr, ppm=ppm, path_lag=lag)
    inc, phase = channel.nco_fields(frame)
    desc.update({"NCO_INC": inc, "NCO_PHASE0": phase})
    return {"index": index, "snr": snr, "pulses": rates.checked_count(desc),
            "spacing": 4 << desc["SPACING"],
            "error": errors(desc, frame, lag + GROUP_DELAY, VARIANTS)}


def weak_frame(args):
    index, seed, deficit = args
    rng = np.random.default_rng([seed, 1000 + deficit, index])
    desc = default_desc(SPACING=1, WINDOW=512, SEG_LEN0=1024, PLACE_LAG=110,
                              SEED=int(rng.integers(0, 1 << 62)))
    rates.frame_fields(desc, channel.mf_taps())
    lag = float(rng.uniform(*rates.PATH_LAG))
    gains = np.array([1.0, 10 ** (deficit / 20.0) * np.exp(2j * math.pi * rng.random())])
    frame = channel.Frame(desc, rates.KEY, rng, snr_db=STRONG_SNR - deficit, path_lag=lag,
                          profile=(np.array([0.0, WEAK_DELAY]), gains))
    inc, phase = channel.nco_fields(frame)
    desc.update({"NCO_INC": inc, "NCO_PHASE0": phase})
    variants = [("", {"PK_LOG2": pk, "SB_SPAN": desc["SB_SPAN"]}) for pk in WEAK_PK]
    return {"deficit": deficit, "error": errors(desc, frame, lag + GROUP_DELAY, variants)}


def stats_line(name, values):
    """Bias, spread and tail shares of the errors; None counts as no path."""
    found = np.array([v for v in values if v is not None])
    missing = len(values) - len(found)
    if not len(found):
        return "  %-24s %5d frames, none with a path" % (name, len(values))
    return ("  %-24s %5d frames  bias %+6.3f  std %6.3f  median %+6.3f  "
            "beyond 1/2 %5.1f%%  beyond 1 %5.1f%%  early %5.1f%%  late %5.1f%%  no path %d"
            % (name, len(values), found.mean(), found.std(), np.median(found),
               100.0 * np.mean(np.abs(found) > 0.5), 100.0 * np.mean(np.abs(found) > 1.0),
               100.0 * np.mean(found < -1.0), 100.0 * np.mean(found > 1.0), missing))


def report_population(results):
    print("(FP_Q10 - RESID_Q10) rounded to 1/64 against the true first-path delay, in samples "
          "(early and late: beyond 1 sample)")
    for k, (name, _) in enumerate(VARIANTS):
        print(stats_line(name, [r["error"][k] for r in results]))
    names = [name for name, _ in VARIANTS]
    shipped = "PK_LOG2 %d, SB_SPAN %d" % (rates.FP_POLICY["PK_LOG2"], rates.FP_POLICY["SB_SPAN"])
    for name in (shipped, BASELINE):
        k = names.index(name)
        print("%s, by per-pulse SNR:" % name)
        for low, high in zip(SNR_BANDS[:-1], SNR_BANDS[1:]):
            rows = [r for r in results if low <= r["snr"] < high or r["snr"] == high]
            print(stats_line("%+d to %+d dB" % (low, high), [r["error"][k] for r in rows]))
        print("%s, by checked pulses N:" % name)
        for low, high in zip(PULSE_BANDS[:-1], PULSE_BANDS[1:]):
            rows = [r for r in results if low <= r["pulses"] < high]
            if rows:
                print(stats_line("%d to %d" % (low, high - 1), [r["error"][k] for r in rows]))
        print("%s, by spacing:" % name)
        for chips in (4, 8, 16):
            rows = [r for r in results if r["spacing"] == chips]
            print(stats_line("%d chips" % chips, [r["error"][k] for r in rows]))


def report_weak(results):
    print("weak first path %.0f samples ahead of a path at %+.0f dB per pulse, N 1024, "
          "spacing 8 chips: share of frames that report it (within 1 sample)"
          % (WEAK_DELAY, STRONG_SNR))
    print("  %-12s %s" % ("deficit", "  ".join("PK_LOG2 %-2d" % pk for pk in WEAK_PK)))
    for deficit in WEAK_DEFICITS:
        rows = [r for r in results if r["deficit"] == deficit]
        shares = []
        for k in range(len(WEAK_PK)):
            values = [r["error"][k] for r in rows]
            shares.append(sum(1 for v in values if v is not None and abs(v) <= 1.0) / len(rows))
        print("  %-12s %s" % ("%d dB" % deficit, "  ".join("%9.0f%%" % (100 * s) for s in shares)))


def run(func, work, jobs, label):
    start = time.time()
    results = []
    with multiprocessing.Pool(jobs) as pool:
        for count, res in enumerate(pool.imap_unordered(func, work, 4), 1):
            results.append(res)
            if count % 250 == 0 or count == len(work):
                print("%s: %d of %d frames (%.0f s)" % (label, count, len(work),
                                                        time.time() - start), flush=True)
    return results


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--frames", type=int, default=2000)
    parser.add_argument("--seed", type=int, default=21)
    parser.add_argument("--max-pulses", type=int, default=rates.FULL_PULSES)
    parser.add_argument("--weak-frames", type=int, default=100,
                        help="frames per deficit of the weak-first-path sweep")
    parser.add_argument("--jobs", type=int, default=rates.default_jobs())
    args = parser.parse_args(argv)
    print("%d frames, seed %d, at most %d pulses, %d processes" % (
        args.frames, args.seed, args.max_pulses, args.jobs), flush=True)

    # Measure the legitimate population
    work = [(k, args.seed, args.max_pulses) for k in range(args.frames)]
    results = run(population_frame, work, args.jobs, "population")
    report_population(sorted(results, key=lambda r: r["index"]))

    # Sweep a weak first path
    work = [(k, args.seed, d) for d in WEAK_DEFICITS for k in range(args.weak_frames)]
    if work:
        report_weak(run(weak_frame, work, args.jobs, "weak first path"))
    return 0


if __name__ == "__main__":
    sys.exit(main())
