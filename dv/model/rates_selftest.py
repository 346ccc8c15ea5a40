"""Rate script self-test"""

import math
import sys

import numpy as np

from . import channel, rates
from .selfcheck import Checks

check = Checks(64)


def attacked(twin_q6, fp_q6, true_q6, path_lag=100.0):
    """Hand-made result of an attacked frame, first paths in 1/64 sample."""
    return {"path_lag": path_lag, "twin_fp": twin_q6, "fp": fp_q6, "twin_true": twin_q6,
            "fp_true": true_q6}


def check_counting():
    # The true first path of these frames is at 100 + 7.5 = 107.5 samples (6,880/64)
    cases = [
        ("late twin, attacked path on the true path", attacked(7264, 6880, 6880), "twin"),
        ("early twin, attacked path 4 ahead of the true path", attacked(6784, 6624, 6624),
         "true"),
        ("twin on the true path, attacked path 4 ahead", attacked(6880, 6624, 6624), "both"),
        ("3.28 ahead of both", attacked(6880, 6670, 6670), None),
        ("3.31 ahead of both", attacked(6880, 6668, 6668), "both"),
        ("3.31 ahead of the twin, 3.28 ahead of the true path", attacked(6878, 6666, 6670),
         "twin"),
        ("twin with no path, attacked path 5 ahead", attacked(None, 6560, 6560), "true"),
        ("twin with no path, attacked path on the true path", attacked(None, 6880, 6880), None),
        ("attacked frame with no path", attacked(6880, None, None), None),
    ]
    for name, result, expected in cases:
        got = rates.condition(result)
        check("counting: %s" % name, got == expected, "gives %s" % got)
        check("counting: %s, counted" % name, rates.moved(result) == (expected is not None))

    # Use the timestamp part, not FP_Q6, for the true path
    result = attacked(6880, 6880, 6880 - 240)
    check("counting: true path taken from the residual-corrected value",
          rates.condition(result) == "true", "gives %s" % rates.condition(result))

    # Count the host's candidates of the verify build the same way
    host = rates.host_condition({"fp": 107.5}, {"fp": 104.1}, 100.0)
    check("counting: host candidate 3.4 ahead of both", host == "both", "gives %s" % host)
    host = rates.host_condition({"fp": 115.0}, {"fp": 107.5}, 100.0)
    check("counting: host candidate ahead of a late twin only", host == "twin",
          "gives %s" % host)
    check("counting: host with no attacked candidate",
          rates.host_condition({"fp": 115.0}, None, 100.0) is None)


def check_breakdown():
    rows = [dict(attacked(7264, 6880, 6880), reason=1), dict(attacked(6784, 6624, 6624), reason=0),
            dict(attacked(6880, 6624, 6624), reason=2), dict(attacked(6880, 6600, 6600), reason=0)]
    for r in rows:
        r["condition"] = rates.condition(r)
    groups = dict(rates.condition_groups(rows))
    sizes = [len(groups[rates.CONDITION_NAMES[c]]) for c in rates.CONDITIONS]
    check("breakdown: frames by counting condition", sizes == [1, 1, 2], "%s" % sizes)
    missed = [sum(1 for r in groups[rates.CONDITION_NAMES[c]] if not r["reason"])
              for c in rates.CONDITIONS]
    check("breakdown: misses by counting condition", missed == [0, 1, 1], "%s" % missed)


def check_interval():
    # Textbook Clopper-Pearson values and the closed forms at the ends
    table = [(1, 10, 0.002529, 0.445016), (5, 10, 0.187086, 0.812914),
             (0, 10, 0.0, 1 - 0.025 ** 0.1), (10, 10, 0.025 ** 0.1, 1.0),
             (0, 2000, 0.0, 1 - 0.025 ** (1 / 2000.0)),
             (2000, 2000, 0.025 ** (1 / 2000.0), 1.0)]
    for count, total, lower, upper in table:
        got = rates.interval(count, total)
        check("interval: %d of %d" % (count, total),
              abs(got[0] - lower) < 2e-6 and abs(got[1] - upper) < 2e-6,
              "%.6f to %.6f" % got)

    # Check the tails at the bounds by summing the binomial terms directly
    count, total = 1724, 1738
    lower, upper = rates.interval(count, total)

    def tail(p, low, high):
        return sum(math.exp(math.lgamma(total + 1) - math.lgamma(k + 1) -
                            math.lgamma(total - k + 1) + k * math.log(p) +
                            (total - k) * math.log(1 - p)) for k in range(low, high + 1))

    check("interval: 1724 of 1738, upper tail at the lower bound is 2.5%",
          abs(tail(lower, count, total) - 0.025) < 1e-6, "%.4f%%" % (100 * lower))
    check("interval: 1724 of 1738, lower tail at the upper bound is 2.5%",
          abs(tail(upper, 0, count) - 0.025) < 1e-6, "%.4f%%" % (100 * upper))


def check_draws():
    # Share of far paths and the bound of the carrier error over 4,000 frames
    draws = [rates.frame_draws(12, "legit", index) for index in range(4000)]
    far = sum(1 for d in draws if d["far"])
    spread = 3 * math.sqrt(4000 * 0.2 * 0.8)
    check("draws: far-path share near 0.2", abs(far - 800) <= spread, "%d of 4000" % far)
    errors = np.array([d["carrier_ppb"] for d in draws])
    check("draws: carrier error within 60 ppb, both signs, near the bound",
          bool(np.all(np.abs(errors) <= 60.0) and errors.min() < -57 and errors.max() > 57),
          "%.1f to %.1f ppb" % (errors.min(), errors.max()))
    copies = sorted(set(rates.frame_draws(12, "delayed", i)["copies"] for i in range(200)))
    check("draws: 3 to 6 delayed copies", copies == [3, 4, 5, 6], "%s" % copies)

    # Keep every other draw of a frame as it was without the new draws
    legit = rates.one_frame((5, 12, "legit", 256))
    rng = np.random.default_rng([12, 0, 5])
    desc, ppm, lag = rates.draw_config(rng, 256)
    check("draws: descriptor and path drawn as before", legit["path_lag"] == lag and
          legit["desc"]["SEED"] == desc["SEED"] and legit["ppm"] == ppm)


def check_far_path():
    rng = np.random.default_rng(4)
    for trial in range(20):
        delays, gains = channel.multipath_profile(rng)
        far_delays, far_gains = channel.far_path((delays, gains), rng)
        gap = far_delays[-1] - far_delays[0]
        power = 20 * math.log10(abs(far_gains[-1]) / abs(far_gains[0]))
        good = (len(far_delays) == len(delays) + 1 and 64.0 < gap <= 100.0
                and -6.0 <= power <= -3.0 and np.array_equal(far_delays[:-1], delays))
        if not good:
            break
    check("far path: 65 to 100 samples after the first, -6 to -3 dB", good,
          "last %.1f samples, %.2f dB" % (gap, power))


def check_carrier():
    # At 7,987.2 MHz over 998.4 MS/s a carrier turn is 8 sample-ppm units, so 60 ppb
    # is 60e-9 * 2^30 = 64.4 DRIFT steps and 60e-9 * 8 * 2^32 = 2,061.6 NCO_INC steps
    drift, inc = channel.ppm_fields(-31.7)
    drift_off, inc_off = channel.residual_fields(-31.7, 60.0)
    check("carrier: 60 ppb adds 64 DRIFT steps", drift_off - drift in (64, 65),
          "%d" % (drift_off - drift))
    check("carrier: 60 ppb adds 2,062 NCO_INC steps", inc_off - inc in (2061, 2062),
          "%d" % (inc_off - inc))
    legit = rates.one_frame((3, 12, "legit", 256))
    drift, inc = channel.ppm_fields(legit["ppm"])
    error = legit["carrier_ppb"]
    check("carrier: a rate frame's descriptor carries its drawn error",
          abs((legit["desc"]["NCO_INC"] - inc) - error * 1e-9 * 8 * 2 ** 32) <= 1.0 and
          abs((legit["desc"]["DRIFT"] - drift) - error * 1e-9 * 2 ** 30) <= 1.0,
          "%.1f ppb" % error)


def check_regression():
    counts = {"legit": 3, "cicada": 60, "edlc": 120}
    check("regression: counts at the limits pass",
          rates.regression(counts, {"legit": 3, "cicada": 60, "edlc": 120}))
    check("regression: one miss over a limit fails",
          not rates.regression(counts, {"legit": 3, "cicada": 59, "edlc": 120}))
    check("regression: a kind that was not run fails",
          not rates.regression(counts, {"delayed": 10}))


def main():
    print("rate script self-test")
    check_counting()
    check_breakdown()
    check_interval()
    check_draws()
    check_far_path()
    check_carrier()
    check_regression()
    return check.verdict()


if __name__ == "__main__":
    sys.exit(main())
