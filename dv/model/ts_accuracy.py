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
PULSE_BANDS = (64, 256, 1024, 4096, 16385)

# Miss classes, in the order they are reported
ONE_SIDED = "path in one model only"
OTHER_LEAD = "different leading-edge lag L"
OTHER_ANCHOR = "same L, different fit anchor"
SAME_ANCHOR = "same L and anchor, more than 1/64 apart"


def one_frame(args):
    index, seed, max_pulses, overrides = args
    rng = np.random.default_rng([seed, index])
    desc, ppm, lag = rates.draw_config(rng, max_pulses)
    taps = channel.mf_taps()
    rates.frame_fields(desc, taps)
    fp_less = overrides.get("fp_less", 0)
    desc["FP_SHIFT"] = max(0, desc["FP_SHIFT"] - fp_less)
    desc.update(overrides.get("fields", {}))
    snr = float(rng.uniform(*SNR_RANGE))
    frame = channel.Frame(desc, rates.KEY, rng, snr_db=snr, ppm=ppm, path_lag=lag)
    inc, phase = channel.nco_fields(frame)
    desc.update({"NCO_INC": inc, "NCO_PHASE0": phase})
    tpl0, tpl1 = channel.fit_templates()
    rec, _, _, info = core.run_frame(desc, rates.KEY, taps, tpl0, tpl1, frame.x_i, frame.x_q)
    twin = floatref.timestamp(desc, taps, tpl0, tpl1, rates.KEY, frame.x_i, frame.x_q)
    out = {"index": index, "snr": snr, "fixed": None, "float": None,
           "pulses": rates.checked_count(desc), "spacing": 4 << desc["SPACING"],
           "config": "spacing %d chips, %d seg" % (4 << desc["SPACING"], desc["NSEG"] + 1)}
    if rec["STATUS"] == fd.ST_OK:
        out.update({"fixed": rec["TS_Q6"], "L": info["fp"]["L"], "A": info["fp"]["ANCHOR"]})
    if twin is not None:
        out.update({"float": twin["TS"], "float_L": twin["L"], "float_A": twin["ANCHOR"]})
    return out


def within(res):
    """Both models found a path and the timestamps differ by at most 1/64 sample."""
    if res["fixed"] is None or res["float"] is None:
        return False
    return abs(res["fixed"] - res["float"]) <= 1.0


def miss_class(res):
    if (res["fixed"] is None) != (res["float"] is None):
        return ONE_SIDED
    if res["L"] != res["float_L"]:
        return OTHER_LEAD
    if res["A"] != res["float_A"]:
        return OTHER_ANCHOR
    return SAME_ANCHOR


def band_line(name, rows):
    counted = [r for r in rows if r["fixed"] is not None or r["float"] is not None]
    good = sum(1 for r in counted if within(r))
    return "  %-26s %4d of %4d within (%.2f%%), %d with no path apart" % (
        name, good, len(counted), 100.0 * good / max(1, len(counted)), len(rows) - len(counted))


def summarise(results):
    """Print the figures and return True when the target is met."""
    neither = [r for r in results if r["fixed"] is None and r["float"] is None]
    counted = [r for r in results if r["fixed"] is not None or r["float"] is not None]
    good = [r for r in counted if within(r)]
    misses = [r for r in counted if not within(r)]
    share = len(good) / max(1, len(counted))
    print("frames %d at per-pulse SNR %+.0f to %+.0f dB, %d with a path in either model, "
          "%d with no path in either model counted apart"
          % (len(results), SNR_RANGE[0], SNR_RANGE[1], len(counted), len(neither)))
    print("fixed TS within 1/64 sample of the floating-point TS: %d of %d (%.2f%%, target %.0f%%)"
          % (len(good), len(counted), 100.0 * share, 100 * TARGET))

    # Count misses by cause
    print("misses by cause:")
    for name in (ONE_SIDED, OTHER_LEAD, OTHER_ANCHOR, SAME_ANCHOR):
        print("  %-42s %d" % (name, sum(1 for r in misses if miss_class(r) == name)))
    both = [r for r in counted if r["fixed"] is not None and r["float"] is not None]
    flips = [r for r in both if r["L"] != r["float_L"]]
    print("frames whose leading-edge lag differs between the models: %d, of which %d within"
          % (len(flips), sum(1 for r in flips if within(r))))
    diff = np.array([r["fixed"] - r["float"] for r in both if r["A"] == r["float_A"]])
    if len(diff):
        print("same anchor: %d frames, mean difference %+.3f, RMS %.3f, largest %.2f (1/64 sample)"
              % (len(diff), diff.mean(), np.sqrt(np.mean(diff ** 2)), np.abs(diff).max()))

    # Break down by SNR, N and configuration
    print("by per-pulse SNR:")
    for low, high in zip(SNR_BANDS[:-1], SNR_BANDS[1:]):
        print(band_line("%+d to %+d dB" % (low, high),
                        [r for r in results if low <= r["snr"] < high or r["snr"] == high]))
    print("by checked pulses N:")
    for low, high in zip(PULSE_BANDS[:-1], PULSE_BANDS[1:]):
        rows = [r for r in results if low <= r["pulses"] < high]
        if rows:
            print(band_line("%d to %d" % (low, high - 1), rows))
    print("by configuration:")
    for config in sorted(set(r["config"] for r in results)):
        print(band_line(config, [r for r in results if r["config"] == config]))
    for r in misses[:20]:
        print("  miss: frame %d, SNR %+.1f dB, N %d, %s, %s, fixed %s, float %s" % (
            r["index"], r["snr"], r["pulses"], r["config"], miss_class(r), r["fixed"],
            "none" if r["float"] is None else "%.2f" % r["float"]))
    return share >= TARGET


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--frames", type=int, default=2000)
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--max-pulses", type=int, default=rates.CI_PULSES)
    parser.add_argument("--jobs", type=int, default=rates.default_jobs())
    parser.add_argument("--fp-less", type=int, default=0,
                        help="lower FP_SHIFT below the host policy by this much")
    parser.add_argument("--set", action="append", default=[], metavar="FIELD=VALUE",
                        help="override a descriptor field of the host policy")
    args = parser.parse_args(argv)
    fields = {}
    for item in args.set:
        name, value = item.split("=")
        fields[name] = int(value, 0)
    overrides = {"fp_less": args.fp_less, "fields": fields}
    print("%d frames, seed %d, at most %d pulses, %d processes%s" % (
        args.frames, args.seed, args.max_pulses, args.jobs,
        "".join(", %s=%d" % item for item in sorted(fields.items()))), flush=True)

    # Run the frames
    start = time.time()
    results = []
    work = [(k, args.seed, args.max_pulses, overrides) for k in range(args.frames)]
    with multiprocessing.Pool(args.jobs) as pool:
        for count, res in enumerate(pool.imap_unordered(one_frame, work, 4), 1):
            results.append(res)
            if count % 250 == 0:
                print("%d of %d frames (%.0f s)" % (count, args.frames, time.time() - start),
                      flush=True)
    results.sort(key=lambda r: r["index"])

    if summarise(results):
        print("timestamp target met")
        print("TEST PASSED")
        return 0
    print("timestamp target missed")
    print("TEST FAILED")
    return 1


if __name__ == "__main__":
    sys.exit(main())
