"""Fixed-point timestamp against the floating-point twin."""

import argparse
import multiprocessing
import sys
import time

import numpy as np

from . import channel, core, floatref, rates
from . import fields as fd

SNR_RANGE = (-10.0, 5.0)
TARGET = 0.99
SNR_BANDS = (-10, -5, 0, 5)


def one_frame(args):
    index, seed, max_pulses, fp_less, thr_factor = args
    rng = np.random.default_rng([seed, index])
    desc, ppm, lag = rates.draw_config(rng, max_pulses)
    desc["FP_SHIFT"] = max(0, desc["FP_SHIFT"] - fp_less)
    if thr_factor:
        desc["THR_FACTOR"] = thr_factor
    taps = channel.mf_taps()
    rates.frame_fields(desc, taps)
    snr = float(rng.uniform(*SNR_RANGE))
    frame = channel.Frame(desc, rates.KEY, rng, snr_db=snr, ppm=ppm, path_lag=lag)
    inc, phase = channel.nco_fields(frame)
    desc.update({"NCO_INC": inc, "NCO_PHASE0": phase})
    tpl0, tpl1 = channel.fit_templates()
    rec, _, _, info = core.run_frame(desc, rates.KEY, taps, tpl0, tpl1, frame.x_i, frame.x_q)
    twin = floatref.timestamp(desc, taps, tpl0, tpl1, rates.KEY, frame.x_i, frame.x_q)
    out = {"index": index, "snr": snr, "fixed": None, "float": None,
           "config": "spacing %d chips, %d seg" % (4 << desc["SPACING"], desc["NSEG"] + 1)}
    if rec["STATUS"] == fd.ST_OK:
        out["fixed"] = rec["TS_Q6"]
        out["L"] = info["fp"]["L"]
    if twin is not None:
        out["float"] = twin["TS"]
        out["float_L"] = twin["L"]
    return out


def within(res):
    """Both models found a path and the timestamps differ by at most 1/64 sample."""
    if res["fixed"] is None or res["float"] is None:
        return False
    return abs(res["fixed"] - res["float"]) <= 1.0


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--frames", type=int, default=2000)
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--max-pulses", type=int, default=rates.CI_PULSES)
    parser.add_argument("--jobs", type=int, default=rates.default_jobs())
    parser.add_argument("--fp-less", type=int, default=0,
                        help="lower FP_SHIFT below the usual choice by this much")
    parser.add_argument("--thr-factor", type=lambda v: int(v, 0), default=0,
                        help="THR_FACTOR in place of the usual 0xC0")
    args = parser.parse_args(argv)
    print("%d frames, seed %d, at most %d pulses, %d processes" % (
        args.frames, args.seed, args.max_pulses, args.jobs), flush=True)

    # Run the frames
    start = time.time()
    results = []
    work = [(k, args.seed, args.max_pulses, args.fp_less, args.thr_factor)
            for k in range(args.frames)]
    with multiprocessing.Pool(args.jobs) as pool:
        for count, res in enumerate(pool.imap_unordered(one_frame, work, 4), 1):
            results.append(res)
            if count % 250 == 0:
                print("%d of %d frames (%.0f s)" % (count, args.frames, time.time() - start),
                      flush=True)
    results.sort(key=lambda r: r["index"])

    # Compare; a frame where either model finds no path counts as a miss
    good = [r for r in results if within(r)]
    one_sided = sum(1 for r in results if (r["fixed"] is None) != (r["float"] is None))
    neither = sum(1 for r in results if r["fixed"] is None and r["float"] is None)
    other_lag = sum(1 for r in results if r["fixed"] is not None and r["float"] is not None
                    and r["L"] != r["float_L"])
    total = len(results)
    print("frames %d at per-pulse SNR %+.0f to %+.0f dB" % (total, SNR_RANGE[0], SNR_RANGE[1]))
    print("fixed TS within 1/64 sample of the floating-point TS: %d (%.2f%%, target %.0f%%)" % (
        len(good), 100.0 * len(good) / total, 100 * TARGET))
    print("no path in either model: %d, path in one model only: %d, other leading-edge lag: %d"
          % (neither, one_sided, other_lag))
    print("within 1/64 sample over the %d frames where a model found a path: %.2f%%" % (
        total - neither, 100.0 * len(good) / max(1, total - neither)))
    for low, high in zip(SNR_BANDS[:-1], SNR_BANDS[1:]):
        band = [r for r in results if low <= r["snr"] < high or (high == SNR_BANDS[-1]
                                                                  and r["snr"] == high)]
        print("  SNR %+d to %+d dB: %d of %d within" % (
            low, high, sum(1 for r in band if within(r)), len(band)))
    for config in sorted(set(r["config"] for r in results)):
        band = [r for r in results if r["config"] == config]
        print("  %-24s %d of %d within" % (config, sum(1 for r in band if within(r)), len(band)))
    for r in [r for r in results if not within(r)][:10]:
        print("  outside: frame %d, SNR %+.1f dB, %s, fixed %s, float %s" % (
            r["index"], r["snr"], r["config"], r["fixed"],
            "none" if r["float"] is None else "%.2f" % r["float"]))
    if len(good) >= TARGET * total:
        print("timestamp target met")
        print("TEST PASSED")
        return 0
    print("timestamp target missed")
    print("TEST FAILED")
    return 1


if __name__ == "__main__":
    sys.exit(main())
