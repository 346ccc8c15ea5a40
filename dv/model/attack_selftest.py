"""Causality checks of the attack generator"""

import math
import sys

import numpy as np

from . import channel, core
from .selfcheck import Checks
from .vectors import default_desc

KEY = bytes(range(0x10, 0x20))
check = Checks(60)


def pulse_train(seed, spacing, lengths, path_lag):
    """True first-path times and polarities of one descriptor."""
    padded = lengths + [64] * (4 - len(lengths))
    desc = default_desc(SPACING=spacing, NSEG=len(lengths) - 1, SEG_LEN0=padded[0],
                        SEG_LEN1=padded[1], SEG_LEN2=padded[2], SEG_LEN3=padded[3], GAP0=37,
                        GAP1=5, GAP2=120, DRIFT=channel.ppm_fields(-33.0)[0], SEED=seed)
    pos, resid, _ = core.pulse_positions(desc)
    times = pos + resid / float(1 << 30) + path_lag
    pol = core.polarities(KEY, seed, len(pos))
    length = int(times[-1]) + 64
    return times, pol, length


def before(values, limit):
    """Sample indices below limit."""
    return values[:max(0, min(len(values), int(math.ceil(limit))))]


def check_variant(variant, spacing, lengths, shift, latency, attack_db):
    name = "%s S%d shift %.1f latency %.1f" % (variant, 4 << spacing, shift, latency)
    rng = np.random.default_rng([spacing, len(lengths), int(10 * shift)])
    times, pol, length = pulse_train(int(rng.integers(1, 1 << 40)), spacing, lengths, 101.3)
    amplitude = 10 ** (attack_db / 20) * 7.0 * np.exp(2j * math.pi * rng.random())
    guess = 1 - 2 * rng.integers(0, 2, len(pol))
    commit = channel.commit_times(times, latency)

    def wave(polarity):
        return channel.edlc_waveform(length, times, amplitude, guess, polarity, shift, latency,
                                     variant, commit_raise=0.7)

    reference = wave(pol)

    # Expect nothing when the commit comes after every tap that reaches the advanced lag
    if variant == "commit_only" and shift - channel.MAIN_LOBE + latency > 8.0:
        check("%s: nothing to send" % name, np.max(np.abs(reference)) == 0.0)
        return
    check("%s: waveform present" % name, np.max(np.abs(reference)) > 0.1)

    # Flip the true polarities of the pulses from q on
    changed = 0
    unchanged = True
    for q in sorted(set(rng.integers(0, len(pol), 12).tolist()) | {0, len(pol) - 1}):
        flipped = pol.copy()
        flipped[q:] = -flipped[q:]
        other = wave(flipped)
        unchanged &= bool(np.array_equal(before(other, commit[q]), before(reference, commit[q])))
        changed += int(np.max(np.abs(other - reference)) > 0)
    check("%s: flips after commit leave earlier samples identical" % name, unchanged)
    check("%s: flips after commit change later samples" % name, changed > 0, "%d of 14" % changed)

    # Replace the polarities from q on by unrelated ones
    same = True
    for q in rng.integers(0, len(pol), 8):
        mixed = pol.copy()
        mixed[q:] = 1 - 2 * rng.integers(0, 2, len(pol) - q)
        same &= bool(np.array_equal(before(wave(mixed), commit[q]),
                                    before(reference, commit[q])))
    check("%s: samples before commit ignore later polarities" % name, same)

    # Flip one pulse alone and find the first sample it moves
    worst = np.inf
    for p in rng.integers(0, len(pol), 16):
        flipped = pol.copy()
        flipped[p] = -flipped[p]
        moved = np.nonzero(np.abs(wave(flipped) - reference) > 0)[0]
        if len(moved):
            worst = min(worst, moved[0] - commit[p])
    check("%s: a pulse's polarity shows no earlier than its commit" % name, worst >= 0,
          "first change %.2f samples after commit" % worst)

    # Check the commit against the true main lobe
    lead = commit - (times - channel.MAIN_LOBE)
    check("%s: commit is 0.5 to 2 samples into the main lobe" % name,
          bool(np.all(lead >= 0.5 - 1e-9) and np.all(lead <= 2.0 + 1e-9)))

    # Send pulses one at a time and weigh what precedes each commit
    head_energy = []
    for p in rng.integers(0, len(pol), 16):
        alone = channel.edlc_waveform(length, times[p:p + 1], amplitude, guess[p:p + 1],
                                      pol[p:p + 1], shift, latency, variant, commit_raise=0.7)
        head_energy.append(float(np.sum(np.abs(before(alone, commit[p])) ** 2)))
    if variant == "commit_only":
        check("%s: no energy ahead of the commit" % name, max(head_energy) == 0.0)
    else:
        check("%s: guessed head carries energy" % name, min(head_energy) > 0.0)


def check_delayed(spacing, lengths, advance, latency):
    period = 8 << spacing
    name = "delayed copies S%d advance %.1f latency %.1f" % (4 << spacing, advance, latency)
    rng = np.random.default_rng([spacing, 77, int(10 * advance)])
    times, pol, length = pulse_train(int(rng.integers(1, 1 << 40)), spacing, lengths, 90.6)
    length += 200
    delays = channel.copy_delays(period, advance, 5)
    commit = channel.commit_times(times, latency)

    def wave(polarity):
        return channel.delayed_waveform(length, times, 4.0, polarity, delays, latency)

    reference = wave(pol)
    check("%s: waveform present" % name, np.max(np.abs(reference)) > 0.1)

    # Check the copies sit whole periods after the advanced lag
    lags = (delays + advance) / period
    check("%s: copies land on the advanced lag's class" % name,
          bool(np.allclose(lags, np.round(lags)) and np.all(delays >= channel.COPY_LEAST)),
          "delays %s" % " ".join("%.1f" % d for d in delays))

    # Flip the true polarities from q on
    unchanged = True
    changed = 0
    for q in sorted(set(rng.integers(0, len(pol), 12).tolist()) | {0, len(pol) - 1}):
        flipped = pol.copy()
        flipped[q:] = -flipped[q:]
        other = wave(flipped)
        unchanged &= bool(np.array_equal(before(other, commit[q]), before(reference, commit[q])))
        changed += int(np.max(np.abs(other - reference)) > 0)
    check("%s: flips after commit leave earlier samples identical" % name, unchanged)
    check("%s: flips after commit change later samples" % name, changed > 0, "%d of 14" % changed)

    # Flip one pulse alone and find the first sample it moves
    worst = np.inf
    for p in rng.integers(0, len(pol), 16):
        flipped = pol.copy()
        flipped[p] = -flipped[p]
        moved = np.nonzero(np.abs(wave(flipped) - reference) > 0)[0]
        if len(moved):
            worst = min(worst, moved[0] - commit[p])
    check("%s: a pulse's polarity shows no earlier than its commit" % name, worst >= 0,
          "first change %.2f samples after commit" % worst)


def check_lobe():
    check("main lobe starts at the first zero of the pulse",
          abs(float(channel.rrc(channel.MAIN_LOBE))) < 1e-9
          and float(channel.rrc(channel.MAIN_LOBE - 0.01)) > 0)


def check_power():
    rng = np.random.default_rng(3)
    times, pol, length = pulse_train(77, 1, [256], 80.0)
    guess = 1 - 2 * rng.integers(0, 2, len(pol))
    amplitude = 5.0
    wave = channel.edlc_waveform(length, times, amplitude, guess, pol, 6.0, 1.0, "commit_only")
    energy = float(np.sum(np.abs(wave) ** 2)) / len(pol)
    expected = amplitude ** 2 * channel.PULSE_ENERGY
    check("commit-only energy per pulse equals the attack power",
          abs(energy / expected - 1) < 1e-9, "%.2f against %.2f" % (energy, expected))
    scaled = channel.edlc_waveform(length, times, amplitude, guess, pol, 6.0, 1.0, "scaled")
    raised = channel.edlc_waveform(length, times, amplitude, guess, pol, 6.0, 1.0, "raised",
                                   commit_raise=1.0)
    peak = float(np.max(np.abs(raised)))
    check("raised commit reaches the ADC range", 0.9 * channel.ADC_PEAK <= peak
          <= 1.1 * channel.ADC_PEAK, "peak %.1f" % peak)
    check("scaled head and commit stay at the attack power",
          float(np.max(np.abs(scaled))) <= 1.01 * amplitude)


def main():
    print("attack generator self-test")
    check_lobe()
    check_power()
    for variant in channel.EDLC_VARIANTS:
        check_variant(variant, 0, [128, 64], 3.3, 0.5, 20.0)
        check_variant(variant, 1, [200], 6.0, 1.2, 0.0)
        check_variant(variant, 2, [64, 64, 96], 9.7, 2.0, -10.0)
    check("delayed copies at spacing 4, 5 samples ahead: 11 to 43 samples late",
          channel.copy_delays(8, 5.0, 5).tolist() == [11, 19, 27, 35, 43])
    check_delayed(0, [128, 64], 5.0, 0.5)
    check_delayed(1, [200], 3.3, 1.2)
    check_delayed(2, [64, 64, 96], 9.7, 2.0)
    return check.verdict()


if __name__ == "__main__":
    sys.exit(main())
