"""Fixed-point timestamp against the floating-point twin."""

import argparse
import multiprocessing
import sys
import time

import numpy as np

from . import channel, core, floatref
from . import fields as fd
from .rates import KEY, PATH_LAG, frame_desc

SNR_RANGE = (-10.0, 5.0)
TARGET = 0.99


def one_frame(args):
    index, seed = args
    rng = np.random.default_rng([seed, index])
    ppm = rng.uniform(-40, 40)
    snr = rng.uniform(*SNR_RANGE)
    desc = frame_desc(rng, ppm)
    frame = channel.Frame(desc, KEY, rng, snr_db=snr, ppm=ppm, path_lag=rng.uniform(*PATH_LAG))
    inc, phase = channel.nco_fields(frame)
    desc.update({"NCO_INC": inc, "NCO_PHASE0": phase})
    taps = channel.mf_taps()
    tpl0, tpl1 = channel.fit_templates()
    rec, _, _, info = core.run_frame(desc, KEY, taps, tpl0, tpl1, frame.x_i, frame.x_q)
    twin = floatref.timestamp(desc, taps, tpl0, tpl1, KEY, frame.x_i, frame.x_q)
    out = {"snr": snr, "fixed": None, "float": None}
    if rec["STATUS"] == fd.ST_OK:
        out["fixed"] = rec["TS_Q6"]
        out["L"] = info["fp"]["L"]
    if twin is not None:
        out["float"] = twin["TS"]
        out["float_L"] = twin["L"]
    return out


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--frames", type=int, default=400)
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args(argv)
    start = time.time()
    results = []
    work = [(k, args.seed) for k in range(args.frames)]
    with multiprocessing.Pool(args.jobs) as pool:
        for count, res in enumerate(pool.imap_unordered(one_frame, work, 4), 1):
            results.append(res)
            if count % 100 == 0:
                print("%d of %d frames (%.0f s)" % (count, args.frames, time.time() - start),
                      flush=True)

    # Compare where both found a path; a path found by one model only counts as a miss
    within = 0
    within_rounded = 0
    other_lag = 0
    misses = []
    for res in results:
        if res["fixed"] is None or res["float"] is None:
            misses.append(res)
            continue
        diff = res["fixed"] - res["float"]
        if abs(diff) <= 1.0:
            within += 1
        else:
            misses.append(res)
        if abs(res["fixed"] - int(np.floor(res["float"] + 0.5))) <= 1:
            within_rounded += 1
        if res["L"] != res["float_L"]:
            other_lag += 1
    total = len(results)
    print("frames %d at per-pulse SNR %.0f to %+.0f dB" % (total, SNR_RANGE[0], SNR_RANGE[1]))
    print("fixed TS within 1/64 sample of the floating-point TS: %d (%.2f%%, target %.0f%%)" % (
        within, 100.0 * within / total, 100 * TARGET))
    print("fixed TS within one LSB of the floating-point TS rounded to 1/64: %d (%.2f%%)" % (
        within_rounded, 100.0 * within_rounded / total))
    print("frames where the two models chose different leading-edge lags: %d" % other_lag)
    for edge in (-10, -5, 0):
        band = [r for r in results if edge <= r["snr"] < edge + 5]
        good = [r for r in band if r not in misses]
        if band:
            print("  SNR %+d to %+d dB: %d of %d within" % (edge, edge + 5, len(good), len(band)))
    if within >= TARGET * total:
        print("timestamp target met")
        print("TEST PASSED")
    else:
        print("timestamp target missed")
        print("TEST FAILED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
