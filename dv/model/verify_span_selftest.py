"""Verify build span cases"""

import math
import sys

import numpy as np

from . import channel, core, rates, verify
from . import fields as fd
from .selfcheck import Checks
from .span_review_selftest import KEY, TAPS, host_fields, job

check = Checks(66)


def bits(reason):
    names = {fd.RSN_EARLY: "EARLY", fd.RSN_OUTSIDE: "OUTSIDE", fd.RSN_NO_PATH: "NO_PATH",
             fd.RSN_SPAN: "SPAN", fd.RSN_PRE: "PRE", fd.RSN_WEAK: "WEAK"}
    found = [name for bit, name in sorted(names.items()) if reason >> bit & 1]
    if reason & rates.HOST_WITHHELD:
        found.append("WITHHELD")
    return "+".join(found) or "pass"


def correlation_by_hand(pol, lag_pulses):
    """Sum over p of s(p) s(p - d) for a sequence with no gaps."""
    return int(sum(int(pol[p]) * int(pol[p - lag_pulses]) for p in range(lag_pulses, len(pol))))


def check_host_rule():
    """Host rule on a noise-free CIR correlated by hand from one path."""
    desc = job(0, [64], window=256, seed=0x6500)
    pos = core.pulse_positions(desc)[0]
    pol = core.polarities(KEY, desc["SEED"], len(pos))
    count = len(pos)
    period = fd.spacing_samples(desc)
    depth = rates.alias_depth(desc)
    path = 150
    amplitude = 3.0 - 4.0j

    # Correlate a single-path channel by hand
    y = np.zeros(int(pos[-1]) + desc["WINDOW"] + 1, dtype=np.complex128)
    y[pos + path] += amplitude * pol
    cir = np.array([np.sum(pol * y[pos + lag]) for lag in range(desc["WINDOW"])])

    # Pick the class lag with the largest sidelobe inside the depth
    shifts = [m for m in range(-depth, depth + 1) if m]
    side = max(shifts, key=lambda m: abs(correlation_by_hand(pol, abs(m))))
    sidelobe = abs(correlation_by_hand(pol, abs(side)) * amplitude) ** 2
    lag = path + side * period
    check("CIR at the sidelobe lag is the hand-summed sidelobe",
          abs(abs(cir[lag]) ** 2 - sidelobe) < 1e-6, "%.1f" % sidelobe)

    # Set a threshold that the raw sidelobe crosses twice over
    host = {"THR_FULL": sidelobe / 2.0}
    used = np.ones(count, dtype=bool)
    corr = core.sequence_correlation(pos, pol, used, period, 2 * depth)
    policy = rates.SPAN_POLICY
    results = {}
    for name, where, expected in (("sidelobe", lag, 0.0),
                                  ("path", path, (count * abs(amplitude)) ** 2)):
        energy = rates.host_sidelobe_free(cir, where, corr, period, depth, count)
        results[name] = rates.host_withholds(dict(host, SLF_ENERGY=energy), policy)
        check("sidelobe-free energy on the %s is %.0f" % (name, expected),
              abs(energy - expected) <= 1e-6 * (count * abs(amplitude)) ** 2, "%.4g" % energy)
    check("host withholds a candidate on the sidelobe", results["sidelobe"])
    check("host keeps a candidate on the path", not results["path"])


def q4_frame(attack):
    """Row Q4's frame: N = 4,096, true path at -5 dB, commit-only attacker at +20 dB."""
    desc = job(1, [4096], place_lag=100, seed=0x6400, EARLY_EN=1)
    extra = {}
    if attack:
        extra = dict(attack="edlc", edlc_variant="commit_only", attack_db=20.0,
                     attack_taps=channel.mf_taps(), attack_rng=np.random.default_rng(11))
    frame = channel.Frame(desc, KEY, np.random.default_rng(7), snr_db=-5.0, path_lag=100.0,
                          profile=(np.array([0.0]), np.array([1.0])), **extra)
    inc, phase = channel.nco_fields(frame)
    desc.update({"NCO_INC": inc, "NCO_PHASE0": phase})
    rates.frame_fields(desc, TAPS)
    desc.update(rates.host_policy(rates.NOISE_SIGMA, TAPS, desc["MF_SHIFT"],
                                  fd.span_checked(desc), desc["DC_LOG2"],
                                  dict(rates.POLICY, **rates.SPAN_POLICY["F_CHANGE"])))
    desc.update(host_fields(desc, verify_build=True))
    return desc, frame


def check_q4():
    """Verify job at a candidate 5 samples ahead of the true peak, and at the peak."""
    true_lag = int(math.floor(100.0 + channel.MF_CENTRE))
    cases = (("commit-only attack, candidate 5 samples early", True, true_lag - 5, False),
             ("legitimate frame, candidate on the true peak", False, true_lag, True))
    for name, attack, lag, clear in cases:
        desc, frame = q4_frame(attack)
        check("%s: descriptor is valid" % name, verify.validate(dict(desc, PLACE_LAG=lag)))
        rec, _, info = verify.run_job(dict(desc, PLACE_LAG=lag), KEY, TAPS, frame.x_i, frame.x_q)
        coherent = (rec["T_I"] ** 2 + rec["T_Q"] ** 2) / (256.0 * rec["N"])
        print("  %s: lag %d, coherent energy %.1f pe against COH_MIN %d pe, %s" % (
            name, lag, coherent, core.coh_value(desc["COH_MIN"]), bits(rec["REASON"])))
        if clear:
            check("%s: passes" % name, rec["REASON"] == 0)
        else:
            check("%s: rejected" % name, rec["REASON"] != 0)


def check_scoring():
    """The rate script scores a verify frame at the host's candidate alone."""
    desc = job(1, [1024], place_lag=100, seed=0x6600, EARLY_EN=1)
    frame = channel.Frame(desc, KEY, np.random.default_rng(3), snr_db=0.0, path_lag=100.0,
                          profile=(np.array([0.0]), np.array([1.0])))
    inc, phase = channel.nco_fields(frame)
    desc.update({"NCO_INC": inc, "NCO_PHASE0": phase})
    rates.frame_fields(desc, TAPS)
    saved = rates.SPAN, rates.REACH
    rates.SPAN, rates.REACH = True, True
    try:
        data = rates.analyse(desc, frame)
    finally:
        rates.SPAN, rates.REACH = saved
    reason = rates.span_reason(data, desc, rates.SPAN_POLICY, verify=True)[0]
    check("legitimate verify frame passes at the host's candidate", reason == 0, bits(reason))

    # Drop the block's own first path, as when it is missing or outside
    lost = dict(data, record=dict(data["record"], STATUS=fd.ST_NO_PATH), span=None)
    lost.pop("pe", None)
    moved = rates.span_reason(lost, desc, rates.SPAN_POLICY, verify=True)[0]
    check("same verdict without the block's first path", moved == reason, bits(moved))
    inline = rates.span_reason(lost, desc, rates.SPAN_POLICY)[0]
    check("inline scoring of that frame still rejects it", inline != 0, bits(inline))


def main():
    print("verify build span cases, policy %s" % ", ".join(
        "%s %s" % kv for kv in sorted(rates.SPAN_POLICY.items())), flush=True)
    check_host_rule()
    check_q4()
    check_scoring()
    return check.verdict()


if __name__ == "__main__":
    sys.exit(main())
