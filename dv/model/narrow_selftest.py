"""Narrow first-path test"""

import math
import sys

import numpy as np

from . import channel, core, rates
from . import fields as fd
from .selfcheck import Checks
from .span_review_selftest import KEY, job, run

check = Checks(66)
FRACTIONS = 64


def single_path(taps, delay, length=48):
    """Floating-point MF output of one noise-free pulse delay samples after sample 16."""
    n = np.arange(length)
    pulse = channel.rrc(n - 16.0 - delay)
    return np.convolve(pulse, np.asarray(taps, dtype=np.float64))[:length]


def edge_ratios(taps, level):
    """Smallest in-phase share of the larger neighbour over every lag from the first
    one at level times the peak up to the peak, for FRACTIONS delays in one sample."""
    worst = math.inf
    for step in range(FRACTIONS):
        y = single_path(taps, step / FRACTIONS)
        peak = int(np.argmax(np.abs(y)))
        first = int(np.nonzero(np.abs(y) >= level * abs(y[peak]))[0][0])
        for lag in range(first, peak + 1):
            share = max(y[lag - 1], y[lag + 1]) * y[lag] / (y[lag] * y[lag])
            worst = min(worst, share)
    return worst


def check_single_path():
    """A band-limited single path never looks narrow, from its leading edge to its peak."""
    limit = rates.SPAN_POLICY["NARROW_FRAC"] / float(1 << core.NARROW_FRACTION)
    # Use taps 6 to 9, the only taps that the span tests allow
    worst = edge_ratios(channel.reach_taps(channel.mf_taps()), 0.1)
    check("single path: neighbour share above NARROW_FRAC / 16", worst > limit,
          "smallest %.3f, limit %.4f" % (worst, limit))

    # Scale the float CIR to integers and compare the bit-exact decision
    desc = {"NARROW_FRAC": rates.SPAN_POLICY["NARROW_FRAC"], "NARROW_MIN": core.coh_encode(1)}
    wrong = 0
    for step in range(FRACTIONS):
        y = single_path(channel.reach_taps(channel.mf_taps()), step / FRACTIONS)
        peak = int(np.argmax(np.abs(y)))
        t = [int(round(4096 * v)) for v in y]
        for lag in range(peak - 1, peak + 1):
            expected = max(y[lag - 1], y[lag + 1]) / y[lag] < desc["NARROW_FRAC"] / 16.0
            found = core.narrow_peak((t[lag - 1], 0), (t[lag], 0), (t[lag + 1], 0), 64, desc)
            wrong += int(found != expected)
    check("bit-exact decision matches the float share on single paths", wrong == 0,
          "%d differ" % wrong)


def check_boundary():
    """Decisions next to the limit and the gate, worked by hand."""
    desc = {"NARROW_FRAC": 7, "NARROW_MIN": core.coh_encode(100)}

    # Share 437 / 1000 is below 7 / 16 = 0.4375, and 438 / 1000 is not
    check("neighbour share 0.437 fails", core.narrow_peak((None, None), (1000, 0), (437, 0), 16,
                                                         desc))
    check("neighbour share 0.438 passes", not core.narrow_peak((None, None), (1000, 0),
                                                              (438, 0), 16, desc))

    # The larger of the two neighbours counts
    check("a full neighbour on the early side passes",
          not core.narrow_peak((0, 900), (0, 1000), (0, 100), 16, desc))

    # A neighbour in antiphase counts as negative
    check("a strong neighbour in antiphase fails",
          core.narrow_peak((-900, 0), (1000, 0), (-50, 0), 16, desc))

    # |T|^2 = 10^6 against 256 N 100: the gate opens at N = 39 and closes at N = 40
    check("gate open at 256 N NARROW_MIN just below |T|^2",
          core.narrow_peak((0, 0), (1000, 0), (0, 0), 39, desc))
    check("gate closed at 256 N NARROW_MIN just above |T|^2",
          not core.narrow_peak((0, 0), (1000, 0), (0, 0), 40, desc))
    check("NARROW_FRAC 0 turns the test off",
          not core.narrow_peak((0, 0), (1000, 0), (0, 0), 16, dict(desc, NARROW_FRAC=0)))
    check("no neighbour inside the checked lags passes",
          not core.narrow_peak((None, None), (1000, 0), (None, None), 16, desc))


def check_fields():
    """Field placement, policy encoding and validation."""
    desc = job(1, [1024], seed=0x6900)
    fields = rates.span_fields(desc, 1024, 36.5, rates.SPAN_POLICY, 8192)
    policy = rates.SPAN_POLICY
    level = core.coh_value(fields["NARROW_MIN"])
    expected = policy["NARROW_K"] * 36.5 * 10 ** (policy["MARGIN_DB"] / 10.0)
    check("NARROW_MIN holds NARROW_K noise energies with the margin",
          abs(level / expected - 1) < 0.01, "%d against %.1f" % (level, expected))
    check("NARROW_FRAC is the policy's", fields["NARROW_FRAC"] == policy["NARROW_FRAC"])
    verify_fields = rates.span_fields(desc, 1024, 36.5, policy, 8192, verify=True)
    check("verify build leaves the test off",
          verify_fields["NARROW_FRAC"] == 0 and verify_fields["NARROW_MIN"] == 0)

    # Round trip through the descriptor words
    desc.update(fields)
    words = fd.pack_desc(desc)
    back = fd.unpack_desc(words)
    check("NARROW_MIN and NARROW_FRAC survive packing",
          back["NARROW_MIN"] == fields["NARROW_MIN"] and
          back["NARROW_FRAC"] == fields["NARROW_FRAC"] and back["EARLIEST"] == desc["EARLIEST"])
    check("NARROW_FRAC sits in DESC14 bits 31:28", words[14] >> 28 == fields["NARROW_FRAC"])

    # Refuse a test with no gate, a gate past its exponent, and the test on the verify build
    check("NARROW_FRAC without NARROW_MIN is INVALID",
          not fd.validate_span(dict(desc, NARROW_MIN=0)))
    check("NARROW_MIN exponent above 24 is INVALID",
          not fd.validate_span(dict(desc, NARROW_MIN=25 << 7 | 1)))
    check("inline descriptor with the test is valid", fd.validate_span(desc))
    vdesc = dict(desc, ALIAS_DEPTH=0, SLF_FRAC=0, COH_MIN=verify_fields["COH_MIN"])
    check("verify descriptor with the test on is INVALID", not fd.validate_span(vdesc, True))
    check("verify descriptor with the test off is valid",
          fd.validate_span(dict(vdesc, NARROW_FRAC=0, NARROW_MIN=0), True))


def check_frames():
    """Noise-free single-path frames at several fractional delays keep SPAN clear."""
    amplitude = math.sqrt(10 ** 0.5 * 2 * rates.NOISE_SIGMA ** 2 / channel.PULSE_ENERGY)
    clear = 0
    delays = (0.0, 0.25, 0.5, 0.75)
    for k, fraction in enumerate(delays):
        desc = job(1, [1024], seed=0x6A00 + k)
        frame = channel.Frame(desc, KEY, np.random.default_rng(17 + k), amplitude=amplitude,
                              path_lag=100.0 + fraction, noise_sigma=0.0,
                              profile=(np.array([0.0]), np.array([1.0])))
        rec, _, _ = run(desc, frame)
        clear += int(rec["STATUS"] == fd.ST_OK and rec["REASON"] >> fd.RSN_SPAN & 1 == 0)
    check("noise-free single paths keep SPAN clear", clear == len(delays),
          "%d of %d" % (clear, len(delays)))


def main():
    for step in (check_single_path, check_boundary, check_fields, check_frames):
        print("%s:" % step.__doc__.split("\n")[0], flush=True)
        step()
    return check.verdict()


if __name__ == "__main__":
    sys.exit(main())
