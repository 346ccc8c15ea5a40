"""False-alarm and detection rates of the checks"""

import argparse
import math
import multiprocessing
import os
import pickle
import sys
import time

import numpy as np

from . import channel, core, floatref
from . import fields as fd
from .vectors import auto_fp_shift, default_desc

KEY = bytes(range(0x40, 0x50))
PATH_LAG = (96.0, 112.0)
SNR_RANGE = (-15.0, 5.0)
ATTACK_RANGE = (-10.0, 20.0)
FALSE_ALARM_LIMIT = 0.01
DETECTION_TARGET = 0.99
KINDS = ("legit", "cicada", "edlc")
ATTACK_NAMES = {"cicada": "Cicada", "edlc": "early-detect/late-commit", "delayed": "delayed-copy"}

# Attacks that the requirement names no target for, reported apart
EXTRA_KINDS = ("delayed",)
KIND_CODES = {"legit": 0, "cicada": 1, "edlc": 2, "delayed": 3}
TEST_NAMES = {fd.RSN_COHERENCE: "coherence", fd.RSN_PHASE: "phase agreement",
              fd.RSN_DISPERSION: "dispersion", fd.RSN_EARLY: "early-lag energy",
              fd.RSN_OVER_ENERGY: "over-energy"}

# A frame is attacked when the attack moves the first path 1 m (3.3 samples) ahead of
# its unattacked twin's first path, or of the true first path, or both
MOVE_LEAST = 3.3
CONDITIONS = ("twin", "true", "both")
CONDITION_NAMES = {"twin": "ahead of the twin only", "true": "ahead of the true path only",
                   "both": "ahead of both"}

# Delayed-copy attacker: copies of each pulse, each at the drawn attacker power
COPY_COUNT = (3, 6)

# Share of frames with a path past the alias predictor's reach. The host's residual
# carrier and drift error is drawn within SPAN_RESIDUAL_PPB.
FAR_SHARE = 0.2

# Two-sided 95% Clopper-Pearson intervals; the targets are decided on runs of
# DECIDING_FRAMES frames of each kind
CONFIDENCE = 0.95
DECIDING_FRAMES = 2000

# Attack geometry in samples: how far ahead of the true first path the attacker's
# pulses are sent, and how long after the true main lobe arrives the
# early-detect/late-commit attacker can commit to its polarity
ATTACK_SHIFT_RANGE = (3.3, 10.0)
COMMIT_LATENCY_RANGE = (0.5, 2.0)

# Shares of the early-detect/late-commit variants among drawn frames
EDLC_SHARES = {"scaled": 1.0 / 3, "raised": 1.0 / 3, "commit_only": 1.0 / 3}
VARIANT_NAMES = {"scaled": "head and commit at one scale",
                 "raised": "commit raised towards the ADC range",
                 "commit_only": "commit only, far MF taps"}

# Share of previous-segment frames whose attacker is active in segment 1 only
SEGMENT1_SHARE = 0.25

# Noise that the modem reports, per ADC component in LSB
NOISE_SIGMA = 12.0

# Least noise estimate of the span fields, per ADC component in LSB. A noise-free
# frame still leaves the rounding of the ADC and of the signed MF output unexplained,
# and it fails at F from an estimate of the rounding noise alone (model_span_cases).
NOISE_FLOOR_SIGMA = 1.0

# Seed sets: thresholds are chosen on TUNE_SEED and measured on MEASURE_SEED
TUNE_SEED = 11
MEASURE_SEED = 12

# Pulse cap of the CI run; the full run draws up to 16,384 pulses
CI_PULSES = 1024
FULL_PULSES = 16384

# Per-group host policy of the second attempt, chosen on the tuning seed set with
# dv.model.tune_checks --groups, one setting for each spacing code and for N
# under or at least POLICY_SPLIT
POLICY_SPLIT = 256
COMMON = {"NOISE_SCALE": 0, "FLOOR_SIGMAS": 0, "PRE_OFFSET": 32}
POLICIES = {
    (0, 0): dict(COMMON, COH_THR=0, EARLY_SPAN=8, EARLY_THR=192, OVR_FACTOR=24, OVR_RATE=8,
                 PHA_TOL=0, PHA_MIN=0, DISP_HI=255, DISP_LO=0, DISP_MAX=64),
    (0, 1): dict(COMMON, COH_THR=0, EARLY_SPAN=4, EARLY_THR=192, OVR_FACTOR=10, OVR_RATE=128,
                 PHA_TOL=0, PHA_MIN=0, DISP_HI=255, DISP_LO=0, DISP_MAX=64),
    (1, 0): dict(COMMON, COH_THR=0, EARLY_SPAN=0, EARLY_THR=255, OVR_FACTOR=10, OVR_RATE=2,
                 PHA_TOL=0, PHA_MIN=0, DISP_HI=64, DISP_LO=2, DISP_MAX=16),
    (1, 1): dict(COMMON, COH_THR=0, EARLY_SPAN=2, EARLY_THR=64, OVR_FACTOR=12, OVR_RATE=8,
                 PHA_TOL=0, PHA_MIN=0, DISP_HI=64, DISP_LO=0, DISP_MAX=4),
    (2, 0): dict(COMMON, COH_THR=12, EARLY_SPAN=0, EARLY_THR=255, OVR_FACTOR=6, OVR_RATE=128,
                 PHA_TOL=0, PHA_MIN=0, DISP_HI=255, DISP_LO=0, DISP_MAX=64),
    (2, 1): dict(COMMON, COH_THR=0, EARLY_SPAN=3, EARLY_THR=64, OVR_FACTOR=12, OVR_RATE=8,
                 PHA_TOL=1, PHA_MIN=12, DISP_HI=128, DISP_LO=0, DISP_MAX=0),
}

# Use the single policy; the per-group one of the second attempt meets fewer targets
GROUPED = False

# Single policy, chosen on the tuning seed set without groups
POLICY = dict(COMMON, COH_THR=0, EARLY_SPAN=4, EARLY_THR=0xC0, OVR_FACTOR=10, OVR_RATE=128,
              PHA_TOL=1, PHA_MIN=12, DISP_HI=0x40, DISP_LO=0, DISP_MAX=4)

# First-path fields, the same for every spacing
FP_POLICY = {"THR_FACTOR": 0xC0, "THR_MIN": 1024, "PK_LOG2": 4, "SB_SPAN": 31}
# Span study: lags kept after and before F, and how far back the alias predictor looks
SPAN_STUDY = 4
PRE_STUDY = 10
ALIAS_REACH = 64
ALIAS_DEPTH_MAX = 8
OVER_KEEP = 512

# The shipped checker runs the span check; --no-span measures the tests at F alone
# with all 16 MF taps, as shipped before the span check
SPAN = True

# Measure the verify build too, at the candidate of the host's own filter
VERIFY = True

# In-band noise reference: every REFERENCE_STEP-th checked lag from the base, up to
# REFERENCE_LAGS of them and no closer than REFERENCE_GUARD lags to F
REFERENCE_STEP = 4
REFERENCE_LAGS = 4
REFERENCE_GUARD = 12

# The in-band noise may exceed the host's estimate by at most this much
NOISE_CAP_DB = 1.0
RSN_SPAN = core.RSN_SPAN
SPAN_BITS = (1 << fd.RSN_SPAN) | (1 << fd.RSN_PRE) | (1 << fd.RSN_WEAK)

# A verify frame whose candidate the host withholds gets this bit, above the record's
HOST_WITHHELD = 1 << 16
HOST_SLF_SWEEP = (0, 4, 8, 12, 16)

# Carrier frequency error that the host's NCO_INC leaves, at most, in parts per billion.
# UEX_REL covers the coherent loss that it causes over the checked pulses, raised by
# RESIDUAL_GAIN because on the slope of a strong path the loss also spoils the timing
# term (up to 1.48 times the linear-phase loss in model_span_review).
SPAN_RESIDUAL_PPB = 60.0
RESIDUAL_GAIN = 1.5

# The timing term covers the slope of each tested lag alone, not that of its class
# lags. The host adds JITTER_GAIN times the spread of the checked pulses' residuals
# (in samples squared) to UEX_REL, because the timing error of a class lag on the
# slope of a strong path is about that share of its alias energy. The spacing-4 frame
# of model_span_cases (4 x 4,096 pulses at 12 ppm, spread 0.085) needs 1.2, and 2
# leaves a margin over it.
JITTER_GAIN = 2.0

# Span policy chosen on seed set 11 (legitimate frames with far paths and carrier
# residuals, attacked frames counted against the twin) with dv.model.tune_checks
# --span 4 --budget 0.005 --reach. The over-energy count across the span adds no
# detection there, so it is off, and SPAN_COUNT measures the best count alone.
# NARROW_K 40 is the lowest gate of 20, 30 and 40 at which every legitimate frame of
# seed set 11 keeps its neighbour share two noise deviations above NARROW_FRAC / 16.
SPAN_POLICY = {"CHK_SPAN": 4, "PRE_SPAN": 10, "UEX_K": 3.5, "PRE_K": 4.0, "UEX_G": 0.5,
               "MARGIN_DB": 0.5, "SLF": 12, "COH_MARGIN_DB": 3.0, "TAIL": 1,
               "OVC_MARGIN": 12, "OVC_REL": 8, "OVC_RATE": 0, "SIDELOBE": 2,
               "NARROW_K": 40.0, "NARROW_FRAC": 7,
               "F_CHANGE": {"OVR_FACTOR": 100, "OVR_RATE": 1024, "PHA_MIN": 0, "DISP_MAX": 64}}
SPAN_COUNT = dict(SPAN_POLICY, UEX_K=1e9, PRE_K=1e9, SLF=0, MARGIN_DB=0.0, OVC_RATE=192,
                  NARROW_FRAC=0)

# Confine the MF taps to 6 to 9, as the span check requires
REACH = True

SNR_BINS = (-15, -10, -5, 0, 5)
PULSE_BINS = (64, 256, 1024, 4096, 16385)
NOISE_ERRORS = (-1.0, -0.5, 0.0, 0.5)
ATTACK_BINS = (-10, 0, 10, 20)
EARLY_LAGS = 16
PE_KEEP = 2.0


def mf_taps():
    """MF taps of the measurement, cut to taps 6 to 9 when REACH is set."""
    taps = channel.mf_taps()
    return channel.reach_taps(taps) if REACH else taps


def noise_pe(sigma, taps, mf_shift, dc_log2=None):
    """Mean checker pulse energy pe of noise alone at the checked lag.

    Counts the rounding of the ADC, the rotator and the MF, and with DC removal
    (dc_log2 set) the error of the DC estimate, which the MF passes with its
    DC gain because the carrier offset leaves it close to DC.
    """
    rotator = (255.0 / 256) ** 2
    scale = float(1 << (2 * mf_shift))
    variance = ((sigma * sigma + 1.0 / 12) * rotator + 1.0 / 12) * \
        sum(int(t) * int(t) for t in taps) / scale
    if dc_log2 is not None:
        dc_error = sigma * sigma / float(1 << dc_log2) + 1.0 / 12
        variance += dc_error * rotator * sum(int(t) for t in taps) ** 2 / scale
    if mf_shift:
        variance += 1.0 / 12
    return 2.0 * variance / 256.0


def check_noise_pe(samples=200000, tolerance=0.01):
    """Compare noise_pe with noise alone through the bit-exact front end."""
    taps = mf_taps()
    desc = default_desc(NCO_INC=channel.ppm_fields(20.0)[1], NCO_PHASE0=12345)
    rng = np.random.default_rng(5)
    x_i = np.clip(np.round(rng.normal(3.0, NOISE_SIGMA, samples)), -128, 127).astype(np.int64)
    x_q = np.clip(np.round(rng.normal(-2.0, NOISE_SIGMA, samples)), -128, 127).astype(np.int64)
    y_i, y_q, _ = core.front_end(x_i, x_q, desc, taps, samples - 1)
    skip = 1 << desc["DC_LOG2"]
    measured = float(np.mean((y_i[skip:] ** 2 + y_q[skip:] ** 2 + 128) >> 8))
    formula = noise_pe(NOISE_SIGMA, taps, desc["MF_SHIFT"], desc["DC_LOG2"])
    good = abs(measured / formula - 1.0) <= tolerance
    print("noise pe: %.2f from the policy formula, %.2f over %d noise samples of the model: %s"
          % (formula, measured, samples, "ok" if good else "FAIL"))
    return good


def policy_for(spacing, count):
    """Policy of the group that a frame of this spacing code and N falls in."""
    return POLICIES[(spacing, int(count >= POLICY_SPLIT))]


def first_path_policy(desc, policy=None):
    """FP_SHIFT, threshold and search-back fields for the job's CIR pulses."""
    policy = dict(FP_POLICY if policy is None else policy)
    return {
        "FP_SHIFT": auto_fp_shift(checked_count(desc)),
        "THR_FACTOR": policy["THR_FACTOR"],
        "THR_MIN": policy["THR_MIN"],
        "PK_LOG2": policy["PK_LOG2"],
        "SB_SPAN": policy["SB_SPAN"],
    }


def host_policy(sigma, taps, mf_shift, count, dc_log2=None, policy=None):
    """Checker fields that host software writes from the modem's noise estimate.

    sigma is the noise per ADC component in LSB, count the number of checked
    pulses N. E_NOISE is NOISE_SCALE/16 times N times the noise pe, and E_FLOOR
    is FLOOR_SIGMAS/16 standard deviations of the noise in E at one lag.
    """
    policy = dict(POLICY if policy is None else policy)
    noise = noise_pe(sigma, taps, mf_shift, dc_log2)
    e_noise = int(round(count * noise * policy["NOISE_SCALE"] / 16.0))
    return {
        "E_NOISE": min(e_noise, (1 << 32) - 1),
        "E_FLOOR": int(round(policy["FLOOR_SIGMAS"] / 16.0 * math.sqrt(count) * noise)),
        "COH_THR": policy["COH_THR"],
        "EARLY_SPAN": policy["EARLY_SPAN"],
        "EARLY_THR": policy["EARLY_THR"],
        "PRE_OFFSET": policy["PRE_OFFSET"],
        "OVR_THR": min(int(round(policy["OVR_FACTOR"] * noise)), 0xFFFF),
        "OVR_MAX": min((count * policy["OVR_RATE"] + 1023) >> 10, 0xFFFF),
        "PHA_TOL": policy["PHA_TOL"],
        "PHA_MIN": policy["PHA_MIN"],
        "DISP_HI": policy["DISP_HI"],
        "DISP_LO": policy["DISP_LO"],
        "DISP_MAX": policy["DISP_MAX"],
    }


def checked_count(desc):
    """Number of checked pulses N."""
    lengths = fd.seg_lengths(desc)
    return sum(lengths[1:]) if desc["PLACE"] else sum(lengths)


def draw_lengths(rng, segments, max_pulses):
    """Segment lengths of 64 to 4,096 pulses, scaled down to the pulse cap."""
    total = int(round(math.exp(rng.uniform(math.log(64 * segments),
                                           math.log(min(4096 * segments, max_pulses))))))
    weights = rng.uniform(0.5, 1.5, segments)
    lengths = np.maximum(64, np.round(total * weights / weights.sum())).astype(int)
    return [int(min(v, 4096)) for v in lengths]


def draw_config(rng, max_pulses):
    """A legal descriptor across the parameter range, without the checker fields."""
    spacing = int(rng.integers(0, 3))
    chips = 4 << spacing
    segments = int(rng.integers(1, 5))
    while 64 * segments > max_pulses:
        segments -= 1
    lengths = draw_lengths(rng, segments, max_pulses) + [64] * (4 - segments)
    window = 128 * int(rng.integers(2, min(8, chips) + 1))
    place = int(segments > 1 and rng.random() < 0.5)
    ppm = float(rng.uniform(-40, 40))
    drift, _ = channel.ppm_fields(ppm)
    path = float(rng.uniform(*PATH_LAG))
    count = sum(lengths[1:segments]) if place else sum(lengths[:segments])
    desc = default_desc(
        SPACING=spacing, NSEG=segments - 1, WINDOW=window, PLACE=place, DRIFT=drift,
        SEG_LEN0=lengths[0], SEG_LEN1=lengths[1], SEG_LEN2=lengths[2], SEG_LEN3=lengths[3],
        GAP0=int(rng.integers(0, 300)), GAP1=int(rng.integers(0, 300)),
        GAP2=int(rng.integers(0, 300)), FP_SHIFT=auto_fp_shift(count),
        SB_SPAN=2 * chips - 1, PLACE_LAG=int(round(path + 8 + rng.uniform(-4, 4))),
        SEED=int(rng.integers(0, 1 << 62)))
    return desc, ppm, path


def analyse(desc, frame):
    """Record of the bit-exact model and the checker's raw values at the first path."""
    taps = mf_taps()
    tpl0, tpl1 = channel.fit_templates()
    rec, _, _, info = core.run_frame(desc, KEY, taps, tpl0, tpl1, frame.x_i, frame.x_q)
    out = {"record": rec, "base": info["base"]}

    # Verify build: the host's candidate does not depend on the block's first path
    if SPAN and VERIFY and not desc["PLACE"]:
        out["verify"] = verify_features(desc, info)
    if rec["STATUS"] != fd.ST_OK:
        return out
    i = info["fp"]["L"] - info["base"]
    out["L"] = info["fp"]["L"]
    if 0 <= i < 64:
        used = info["used"]
        lag = info["fp"]["L"]
        pos = info["pos"][used]
        pol = info["pol"][used]
        v_i = pol * info["y_i"][pos + lag]
        v_q = pol * info["y_q"][pos + lag]
        pe = (v_i * v_i + v_q * v_q + 128) >> 8
        keep = desc["E_NOISE"] * PE_KEEP / max(1, rec["N"])
        out["pe"] = np.sort(pe[pe > keep]).astype(np.int32)
        out["c_i"] = info["acc"]["C_I"][:, i].copy()
        out["c_q"] = info["acc"]["C_Q"][:, i].copy()
        acc = info["acc"]
        out["t"] = (int(acc["T_I"][i]), int(acc["T_Q"][i]))
        early = [int(acc["E"][i - k]) if i - k >= 0 else -1 for k in range(EARLY_LAGS + 1)]
        out["e"] = early
        if SPAN:
            out["span"] = span_features(desc, rec, info)
    return out


def alias_depth(desc):
    """Pulses either side that the alias predictor looks at, within the N bound."""
    return min(ALIAS_DEPTH_MAX, -(-ALIAS_REACH // fd.spacing_samples(desc)),
               fd.depth_limit(desc))


def span_features(desc, rec, info):
    """Checker values at lags F - PRE_STUDY to F + SPAN_STUDY for the span tests, or None."""
    first = info["fp"]["L"]
    i = first - info["base"]
    if not 0 <= i <= 63:
        return None
    count = rec["N"]
    period = fd.spacing_samples(desc)
    depth = alias_depth(desc)
    study = dict(desc, CHK_SPAN=SPAN_STUDY, ALIAS_DEPTH=depth,
                 SIDELOBE=SPAN_POLICY["SIDELOBE"], RECIP=core.recip_field(count))
    pairs = core.alias_pairs(info["pos"], info["pol"], info["used"], period, depth)
    corr = core.sequence_correlation(info["pos"], info["pol"], info["used"], period, 2 * depth)
    cir_i, cir_q = info["cir"]
    fpr = info["fp"]
    offsets = list(range(max(-PRE_STUDY, -i), min(SPAN_STUDY, 63 - i) + 1))
    tail = (fpr["energy"], fpr["THR_FULL"], fpr["FLOOR_FULL"], count)
    alias, centre = core.inline_alias(cir_i, cir_q, study, first, pairs, corr, offsets)
    tails = [value - plain for value, plain in zip(
        core.inline_alias(cir_i, cir_q, study, first, pairs, corr, offsets, tail)[0], alias)]
    raw = core.inline_alias(cir_i, cir_q, dict(study, SIDELOBE=0), first, pairs, corr,
                            offsets)[0]
    acc = info["acc"]
    used = info["used"]
    pos = info["pos"][used]
    pol = info["pol"][used]
    lags = {}
    for k, value, extra, plain in zip(offsets, alias, tails, raw):
        lag = first + k
        entry = {"T_I": int(acc["T_I"][i + k]), "T_Q": int(acc["T_Q"][i + k]),
                 "E": int(acc["E"][i + k]), "ALIAS": value, "TAIL": extra, "ALIAS_RAW": plain,
                 "SLOPE": core.slope_energy(cir_i, cir_q, desc, lag)}
        if k >= 0:
            v_i = pol * info["y_i"][pos + lag]
            v_q = pol * info["y_q"][pos + lag]
            pe = (v_i * v_i + v_q * v_q + 128) >> 8
            entry["pe_top"] = np.sort(pe)[-OVER_KEEP:].astype(np.int32)
        lags[k] = entry

    # Reference lags ahead of the first path for an in-band noise estimate
    reference = []
    for j in range(0, i - REFERENCE_GUARD + 1, REFERENCE_STEP)[:REFERENCE_LAGS]:
        lag = info["base"] + j
        reference.append({"T_I": int(acc["T_I"][j]), "T_Q": int(acc["T_Q"][j]),
                          "E": int(acc["E"][j]),
                          "ALIAS": core.inline_alias(cir_i, cir_q, dict(study, CHK_SPAN=0), lag,
                                                     pairs, corr)[0][0]})
    resid = info["resid"][used] / float(1 << 30)
    spread = float(np.sum((resid - resid.mean()) ** 2))
    out = {"lags": lags, "reference": reference, "spread": spread,
           "jitter": core.jitter_field(info["resid"][used], count), "centre": centre,
           "THR": fpr["THR_FULL"], "duration": int(pos[-1] - pos[0])}

    return out


def class_amplitudes(cir, lag, corr, period, depth, count):
    """N g(m) of the class lags lag + m P, m = -depth to depth, with the sequence
    sidelobes of the other class lags solved out of the host's CIR."""
    size = 2 * depth + 1
    reach = 2 * depth
    x = np.zeros(size, dtype=np.complex128)
    inside = np.zeros(size, dtype=bool)
    for j, m in enumerate(range(-depth, depth + 1)):
        if 0 <= lag + m * period < len(cir):
            x[j] = cir[lag + m * period]
            inside[j] = True
    matrix = count * np.eye(size)
    for j in range(size):
        for k in range(size):
            if j != k and inside[j] and inside[k]:
                matrix[j, k] = corr[k - j + reach]
    return count * np.linalg.solve(matrix, x)


def host_sidelobe_free(cir, lag, corr, period, depth, count):
    """Energy of the host's sidelobe-free amplitude at lag, in CIR units squared."""
    return float(abs(class_amplitudes(cir, lag, corr, period, depth, count)[depth]) ** 2)


def host_withholds(host, policy):
    """The host's own WEAK rule: it withholds a candidate whose sidelobe-free energy
    is below SLF sixteenths of its threshold."""
    return host["SLF_ENERGY"] * 16.0 < host["THR_FULL"] * policy["SLF"]


def host_alias(cir, lag, pairs, corr, period, depth, count, tail=None):
    """Host's alias term of lag from its floating-point CIR, with the sidelobes solved out.

    tail, when given, is the host's threshold and noise energy of one CIR lag: the
    class lags past the depth above the threshold add N times their energy less the
    noise.
    """
    size = 2 * depth + 1
    g = class_amplitudes(cir, lag, corr, period, depth, count)
    alias = np.delete(g, depth)
    c = np.delete(corr[depth:depth + size].astype(np.float64), depth)
    total = float(np.real(np.conj(alias) @ pairs @ alias) - abs(c @ alias) ** 2 / count)
    if tail is not None:
        threshold, noise = tail
        far = np.arange(lag % period, len(cir), period)
        far = far[np.abs(far - lag) > depth * period]
        energy = np.abs(cir[far]) ** 2
        total += count * float(np.sum(energy[energy > threshold] - noise))
    return total


def verify_features(desc, info):
    """Checker values at the host's floating-point first path, the host's alias terms
    and its sidelobe-free energy there, or None when the host finds no path."""
    taps = mf_taps()
    tpl0, tpl1 = channel.fit_templates()
    pos = info["pos"]
    pol = info["pol"].astype(np.float64)
    count = len(pos)
    y = floatref.front_end(info["x_i"], info["x_q"], desc, taps)
    windows = np.lib.stride_tricks.sliding_window_view(y, desc["WINDOW"])
    cir = pol @ windows[pos]

    # Take the candidate from the host's own filter, with all 16 taps, and the
    # threshold of the tail terms from the CIR through the block's taps
    y = floatref.front_end(info["x_i"], info["x_q"], desc, channel.mf_taps())
    windows = np.lib.stride_tricks.sliding_window_view(y, desc["WINDOW"])
    own = pol @ windows[pos]
    found = floatref.first_path(own, desc, tpl0, tpl1)
    if found is None:
        return None
    first = found["L"]
    block = floatref.first_path(cir, desc, tpl0, tpl1)
    threshold = (block or found)["THR"]

    # Solve the sidelobes out of the host's own CIR at its candidate
    period = fd.spacing_samples(desc)
    depth = alias_depth(desc)
    used = np.ones(count, dtype=bool)
    pairs = core.alias_pairs(pos, info["pol"], used, period, depth)
    corr = core.sequence_correlation(pos, info["pol"], used, period, 2 * depth)
    out = {"L": first, "lags": None, "duration": int(pos[-1] - pos[0]),
           "SLF_ENERGY": host_sidelobe_free(own, first, corr, period, depth, count),
           "THR_FULL": found["THR"] * 4.0 ** desc["FP_SHIFT"]}

    # Accumulate the verify build's own 64 lags around the candidate
    base = first - desc["PRE_OFFSET"]
    if base < 0 or first + SPAN_STUDY + 1 >= desc["WINDOW"]:
        return out
    size = int(pos[-1]) + base + 64
    y_i = np.zeros(size, dtype=np.int64)
    y_q = np.zeros(size, dtype=np.int64)
    y_i[:len(info["y_i"])] = info["y_i"][:size]
    y_q[:len(info["y_q"])] = info["y_q"][:size]
    acc = core.checker_accumulate(y_i, y_q, pos, info["pol"], base, desc["OVR_THR"])
    i = desc["PRE_OFFSET"]
    v_i = info["pol"] * y_i[pos + first]
    v_q = info["pol"] * y_q[pos + first]
    pe = (v_i * v_i + v_q * v_q + 128) >> 8
    keep = desc["E_NOISE"] * PE_KEEP / max(1, count)
    out["check"] = {"record": {"STATUS": fd.ST_OK, "N": count}, "L": first, "base": base,
                    "pe": np.sort(pe[pe > keep]).astype(np.int32),
                    "c_i": acc["C_I"][:, i].copy(), "c_q": acc["C_Q"][:, i].copy(),
                    "t": (int(acc["T_I"][i]), int(acc["T_Q"][i])),
                    "e": [int(acc["E"][i - k]) if i - k >= 0 else -1
                          for k in range(EARLY_LAGS + 1)]}

    # Scale the host CIR by the gain of the rotator table
    resid = info["resid"] / float(1 << 30)
    spread = float(np.sum((resid - resid.mean()) ** 2))
    scaled = cir * (255.0 / 256.0)
    energy = np.abs(scaled) ** 2
    tail = (threshold * 4.0 ** desc["FP_SHIFT"] * (255.0 / 256.0) ** 2,
            float(energy[:1 << desc["NF_LOG2"]].mean()))
    lags = {}
    for k in range(-PRE_STUDY, SPAN_STUDY + 1):
        alias = host_alias(scaled, first + k, pairs, corr, period, depth, count, tail)
        slope = scaled[first + k + 1] - scaled[first + k - 1]
        alias += abs(slope) ** 2 * spread / 4.0
        lags[k] = {"T_I": int(acc["T_I"][i + k]), "T_Q": int(acc["T_Q"][i + k]),
                   "E": int(acc["E"][i + k]), "ALIAS": int(round(alias))}
    out["lags"] = lags
    return out


def residual_share(duration, ppb=SPAN_RESIDUAL_PPB):
    """Coherent loss over a linear phase error across the checked pulses, as a share of
    the coherent energy that is left: (1 - sinc^2) / sinc^2 of half the phase run."""
    half = math.pi * ppb * 1e-9 * channel.CARRIER * duration / channel.SAMPLE_RATE
    kept = (math.sin(half) / half) ** 2 if half else 1.0
    return (1.0 - kept) / kept


def residual_spread(desc):
    """Mean square deviation of the checked pulses' residuals in samples squared,
    from JITTER as the block forms it."""
    _, resid, segment = core.pulse_positions(desc)
    if desc["PLACE"]:
        resid = resid[segment > 0]
    return core.jitter_field(resid, len(resid)) / (256.0 * len(resid))


def span_fields(desc, count, noise, policy, duration=0, verify=False):
    """Span-test fields that the host writes from its noise estimate, raised by its margin.

    duration is the run of the checked pulses in samples, which sets UEX_REL.
    """
    root = math.sqrt(count)

    # Raise the estimate to its floor
    dc_log2 = desc["DC_LOG2"] if desc.get("DC_EN") else None
    noise = max(noise, noise_pe(NOISE_FLOOR_SIGMA, mf_taps(), desc["MF_SHIFT"], dc_log2))
    exact = noise
    noise *= 10 ** (policy.get("MARGIN_DB", 0.0) / 10.0)
    depth = 0 if verify else alias_depth(desc)

    # Take the residual spread from the schedule, as the block forms JITTER
    spread = 0.0 if verify else residual_spread(desc)

    # Allow the over-energy count a share of the pulses and three deviations of it
    allowed = count * policy["OVC_RATE"] / 1024.0
    over_max = int(math.ceil(allowed + 3.0 * math.sqrt(allowed))) if policy["OVC_RATE"] else 0

    # Take out the noise that the coherent sum and every alias lag carry as well. The
    # earlier lags stop at PRE_OFFSET, because a longer PRE_SPAN is INVALID.
    expl = core.expl_encode((count - 1 - 2 * depth) * noise)
    thr = core.expl_encode(policy["UEX_K"] * root * noise)
    scale = int(round(4.0 * policy["PRE_K"] / policy["UEX_K"]))
    out = {
        "SPAN_EN": 1,
        "CHK_SPAN": policy["CHK_SPAN"],
        "PRE_SPAN": min(policy["PRE_SPAN"], desc.get("PRE_OFFSET", policy["PRE_SPAN"])),
        "PRE_SCALE": min(max(scale, 1), 15),
        "ALIAS_DEPTH": depth,
        "SIDELOBE": policy["SIDELOBE"],
        "EXPL_0": expl, "EXPL_1": expl, "EXPL_2": expl, "EXPL_3": expl, "EXPL_4": expl,
        "EXPL_PRE": expl,
        "UEX_THR": thr,
        "UEX_GAIN": min(int(round(policy["UEX_G"] * (1 << core.GAIN_FRACTION) / root)), 255),
        "UEX_REL": min(int(math.ceil((RESIDUAL_GAIN * residual_share(duration)
                                      + (0 if verify else JITTER_GAIN * spread))
                                     * (1 << core.REL_FRACTION))), 255),
        "SLF_FRAC": 0 if verify else policy["SLF"],
        "COH_MIN": 0,
        "OVR_THR": int(round(policy["OVC_MARGIN"] * noise)),
        "OVC_REL": policy["OVC_REL"],
        "OVR_MAX": min(over_max, 0xFFFF) if policy["OVC_RATE"] else 0xFFFF,
        "NARROW_MIN": 0,
        "NARROW_FRAC": 0,
    }

    # Test the width of the first path on the inline build only
    if not verify and policy.get("NARROW_FRAC"):
        out["NARROW_MIN"] = core.coh_encode(policy["NARROW_K"] * noise)
        out["NARROW_FRAC"] = policy["NARROW_FRAC"]

    # Ask the verify build for coherent energy at the candidate near the host's threshold
    if verify:
        level = FP_POLICY["THR_FACTOR"] / 16.0 * exact * 10 ** (-policy["COH_MARGIN_DB"] / 10.0)
        out["COH_MIN"] = core.coh_encode(level)
    return out


def span_reason(data, desc, policy, sigma=NOISE_SIGMA, verify=False, inband=False, raw=False,
                tail=True):
    """Reason of the tests at F under the study's own F policy, with the span tests' bits.

    raw takes the alias term without the sidelobe removal, and tail=False leaves out
    the class lags past the depth.
    """
    desc = dict(desc)
    dc_log2 = desc["DC_LOG2"] if desc["DC_EN"] else None
    desc.update(host_policy(sigma, mf_taps(), desc["MF_SHIFT"], checked_count(desc), dc_log2,
                            dict(POLICY, **policy["F_CHANGE"])))
    span = data.get("span")
    if verify:
        span = data.get("verify")
        if span is None:
            return 1 << fd.RSN_NO_PATH, 0, []
        if span["lags"] is None:
            return 1 << fd.RSN_OUTSIDE, 0, []

        # Score the tests at F at the host's candidate, not at the block's first path
        reason = verdict(span["check"], desc)
        if policy.get("HOST_SLF", True) and host_withholds(span, policy):
            reason |= HOST_WITHHELD
    else:
        reason = verdict(data, desc)
    if reason & ((1 << fd.RSN_NO_PATH) | (1 << fd.RSN_OUTSIDE)):
        return reason, 0, []
    # Report OUTSIDE as the model does when the span lags leave the checked lags
    if span is None or any(k not in span["lags"] for k in range(policy["CHK_SPAN"] + 1)):
        return reason | (1 << fd.RSN_OUTSIDE), 0, []
    offsets = [k for k in range(-policy["PRE_SPAN"], policy["CHK_SPAN"] + 1)
               if k in span["lags"]]
    count = span["check"]["record"]["N"] if verify else data["record"]["N"]
    noise = noise_pe(sigma, mf_taps(), desc["MF_SHIFT"], dc_log2)
    duration = (span if verify else data.get("span") or {}).get("duration", 0)
    fields = span_fields(desc, count, noise, policy, duration, verify)
    fields["JITTER"] = 0 if verify else data["span"]["jitter"]
    lags = {}
    square = 256.0 * count * count
    for k in offsets:
        lag = dict(span["lags"][k])
        if not verify:
            if raw:
                lag["ALIAS"] = lag["ALIAS_RAW"]
            if tail and policy.get("TAIL", 1):
                lag["ALIAS"] += lag["TAIL"]
        lags[k] = lag
    if inband and not verify:
        reference = [core.unexplained(r["E"], r["T_I"], r["T_Q"], count, r["ALIAS"])
                     for r in span.get("reference", [])]
        cap = core.expl_value(fields["EXPL_0"]) * 10 ** (policy.get("CAP_DB", NOISE_CAP_DB)
                                                        / 10.0)
        if len(reference) == REFERENCE_LAGS:
            cap = min(cap, sum(reference) / square / REFERENCE_LAGS)
        for name in ("EXPL_0", "EXPL_1", "EXPL_2", "EXPL_3", "EXPL_4", "EXPL_PRE"):
            fields[name] = core.expl_encode(cap)
        fields["UEX_THR"] = core.expl_encode(core.expl_value(fields["UEX_THR"]) *
                                             math.sqrt(1.25))
    if verify:
        # Fold the host's alias, timing and gain terms into each lag's expected energy
        base = core.expl_value(fields["EXPL_0"])
        pre = max((lags[k]["ALIAS"] for k in offsets if k < 0), default=0)
        for k in offsets:
            a = pre if k < 0 else lags[k]["ALIAS"]
            lags[k]["EXPL"] = core.expl_value(core.expl_encode(
                base + (a + max(a, 0) * fields["UEX_GAIN"] / 4096.0) / square))
            lags[k]["ALIAS"] = 0
            lags[k]["SLOPE"] = 0
    fail_span, fail_pre, margins = core.checker_span(lags, dict(desc, **fields), count)
    if fail_span:
        reason |= 1 << fd.RSN_SPAN
    if fail_pre:
        reason |= 1 << fd.RSN_PRE
    centre = 0 if verify else data["span"]["centre"]
    thr = 0 if verify else data["span"]["THR"]
    if core.weak_first_path(centre, thr, lags[0]["T_I"], lags[0]["T_Q"], count,
                            dict(desc, **fields)):
        reason |= 1 << fd.RSN_WEAK
    if not verify:
        near = [(span["lags"][k]["T_I"], span["lags"][k]["T_Q"]) if k in span["lags"]
                else (None, None) for k in (-1, 0, 1)]
        if core.narrow_peak(near[0], near[1], near[2], count, fields):
            reason |= 1 << fd.RSN_SPAN
    if not verify and policy["OVC_RATE"]:
        over = [core.over_count(span["lags"][k]["pe_top"], lags[k]["T_I"], lags[k]["T_Q"],
                                count, dict(fields, RECIP=core.recip_field(count)))
                for k in range(policy["CHK_SPAN"] + 1)]
        if any(v > fields["OVR_MAX"] for v in over):
            reason |= 1 << fd.RSN_SPAN

    # Give U with the exact noise in noise deviations, for the summaries
    order = list(range(policy["CHK_SPAN"] + 1)) + list(range(-1, -policy["PRE_SPAN"] - 1, -1))
    deviations = [margins[k][0] / square / (math.sqrt(count) * noise) for k in order
                  if k in margins]
    return reason, fail_span | fail_pre << 8, deviations


def frame_fields(desc, taps, sigma=NOISE_SIGMA, span=False):
    """Fields that the host writes for a job; span adds the shipped span policy."""
    dc_log2 = desc["DC_LOG2"] if desc["DC_EN"] else None
    count = checked_count(desc)
    policy = policy_for(desc["SPACING"], count) if GROUPED else POLICY
    if span:
        policy = dict(POLICY, **SPAN_POLICY["F_CHANGE"])
    desc.update(first_path_policy(desc))
    desc.update(host_policy(sigma, taps, desc["MF_SHIFT"], count, dc_log2, policy))
    if span:
        noise = noise_pe(sigma, taps, desc["MF_SHIFT"], dc_log2)
        desc.update(span_fields(desc, count, noise, SPAN_POLICY, checked_duration(desc)))
    return desc


def checked_duration(desc):
    """Samples from the first to the last checked pulse, as the host knows it."""
    pos, _, segment = core.pulse_positions(desc)
    if desc["PLACE"]:
        pos = pos[segment > 0]
    return int(pos[-1] - pos[0])


def first_path_only(desc, frame):
    """FP_Q6 of the bit-exact model and its timestamp part against the true delay, or None.

    The timestamp part is FP_Q10 - RESID_Q10 rounded to 1/64, as TS_Q6 and
    make fp-error take it.
    """
    taps = mf_taps()
    tpl0, tpl1 = channel.fit_templates()
    pos, resid, segment = core.pulse_positions(desc)
    pol = core.polarities(KEY, desc["SEED"], len(pos))
    span_end = int(pos[-1]) + desc["WINDOW"]
    y_i, y_q, _ = core.front_end(frame.x_i, frame.x_q, desc, taps, span_end)
    used = segment > 0 if desc["PLACE"] else np.ones(len(pos), dtype=bool)
    cir_i = core.correlate(y_i, pos[used], pol[used], desc["WINDOW"])
    cir_q = core.correlate(y_q, pos[used], pol[used], desc["WINDOW"])
    fpr = core.first_path(cir_i, cir_q, desc, tpl0, tpl1)
    if fpr["NO_PATH"]:
        return None, None
    mean = core.resid_q10(int(resid[used].sum()), int(np.count_nonzero(used)))
    return fpr["FP_Q6"], core.q10_to_q6(fpr["FP_Q10"] - mean)


def host_candidate(desc, frame):
    """Host's floating-point first path through all 16 MF taps, or None.

    Gives the candidate lag L and the first path in samples against the true
    delay, with the mean pulse residual taken off.
    """
    tpl0, tpl1 = channel.fit_templates()
    pos, resid, _ = core.pulse_positions(desc)
    pol = core.polarities(KEY, desc["SEED"], len(pos)).astype(np.float64)
    y = floatref.front_end(frame.x_i, frame.x_q, desc, channel.mf_taps())
    windows = np.lib.stride_tricks.sliding_window_view(y, desc["WINDOW"])
    cir = pol @ windows[pos]
    found = floatref.first_path(cir, desc, tpl0, tpl1)
    if found is None:
        return None
    return {"L": found["L"], "fp": found["FP"] / 64.0 - float(np.mean(resid)) / (1 << 30)}


def frame_draws(seed, kind, index):
    """Draws of the far path, the carrier error and the delayed copies.

    They come from a stream of their own, so every other draw of a frame is
    the same as without them.
    """
    extra = np.random.default_rng([seed, KIND_CODES[kind], index, 1])
    return {"far": bool(extra.random() < FAR_SHARE), "far_rng": int(extra.integers(0, 1 << 62)),
            "carrier_ppb": float(extra.uniform(-SPAN_RESIDUAL_PPB, SPAN_RESIDUAL_PPB)),
            "copies": int(extra.integers(COPY_COUNT[0], COPY_COUNT[1] + 1))}


def one_frame(args):
    """Legitimate frame, or attacked frame with the first path of its unattacked twin.

    An attacked frame goes through the whole model only when it counts.
    """
    index, seed, kind, max_pulses = args
    taps = mf_taps()
    rng = np.random.default_rng([seed, KIND_CODES[kind], index])
    extra = frame_draws(seed, kind, index)
    desc, ppm, lag = draw_config(rng, max_pulses)
    frame_fields(desc, taps, span=SPAN)
    snr = float(rng.uniform(*SNR_RANGE))
    profile = channel.multipath_profile(rng)
    noise_seed = int(rng.integers(0, 1 << 62))
    attack_db = float(rng.uniform(*ATTACK_RANGE))
    shift = float(rng.uniform(*ATTACK_SHIFT_RANGE))
    latency = float(rng.uniform(*COMMIT_LATENCY_RANGE))
    segments = None
    if desc["PLACE"] and rng.random() < SEGMENT1_SHARE:
        segments = (0,)
    variant = str(rng.choice(list(EDLC_SHARES), p=list(EDLC_SHARES.values())))
    commit_raise = float(rng.random())

    # Add the far path
    if extra["far"]:
        profile = channel.far_path(profile, np.random.default_rng(extra["far_rng"]))
    common = dict(snr_db=snr, ppm=ppm, path_lag=lag, profile=profile)
    frame = channel.Frame(desc, KEY, np.random.default_rng(noise_seed), **common)

    # Hand over the host's offset estimate with its residual error
    _, phase = channel.nco_fields(frame)
    drift, inc = channel.residual_fields(ppm, extra["carrier_ppb"])
    desc.update({"NCO_INC": inc, "NCO_PHASE0": phase, "DRIFT": drift})
    result = {"index": index, "snr": snr, "kind": kind, "path_lag": lag, "desc": desc,
              "ppm": ppm, "far": extra["far"], "carrier_ppb": extra["carrier_ppb"]}
    if kind == "legit":
        result["data"] = analyse(desc, frame)
        return result

    # Draw the attacked twin at the true DRIFT. A commit-only attacker aims at the
    # host's own filter with all 16 taps, which is the worst case for the verify build.
    delays = channel.copy_delays(fd.spacing_samples(desc), shift, extra["copies"])
    true_desc = dict(desc, DRIFT=channel.ppm_fields(ppm)[0])
    attacked = channel.Frame(true_desc, KEY, np.random.default_rng(noise_seed), attack=kind,
                             attack_db=attack_db, attack_shift=shift, commit_latency=latency,
                             attack_segments=segments, edlc_variant=variant,
                             commit_raise=commit_raise, attack_taps=channel.mf_taps(),
                             delays=delays,
                             attack_rng=np.random.default_rng([seed, 9, index]), **common)
    twin_fp, twin_true = first_path_only(desc, frame)
    fp, fp_true = first_path_only(desc, attacked)
    result.update({"attack_db": attack_db, "shift": shift, "latency": latency,
                   "variant": variant if kind == "edlc" else None,
                   "copies": extra["copies"] if kind == "delayed" else None,
                   "segment1": segments is not None, "twin_fp": twin_fp, "fp": fp,
                   "twin_true": twin_true, "fp_true": fp_true})
    result["condition"] = condition(result)

    # Draw the verify build's candidate from the host's own unconfined filter
    if SPAN and VERIFY and not desc["PLACE"]:
        result["host_twin"] = host_candidate(desc, frame)
        result["host_fp"] = host_candidate(desc, attacked)
        result["verify_condition"] = host_condition(result["host_twin"], result["host_fp"], lag)
    if result["condition"] or result.get("verify_condition"):
        result["data"] = analyse(desc, attacked)
        if result["data"]["record"].get("FP_Q6") != result["fp"]:
            raise RuntimeError("frame %d: first path differs between model runs" % index)
    return result


def shift_samples(result):
    """How far the attacker moved the first path ahead of the twin's, in samples, or None."""
    if result["twin_fp"] is None or result["fp"] is None:
        return None
    return (result["twin_fp"] - result["fp"]) / 64.0


def ahead(result):
    """How far the attacked first path lies ahead of the true first path, in samples.

    The true first path is the path delay plus the matched filter's delay. A
    frame with no first path gives NaN.
    """
    if "fp_true" in result:
        if result["fp_true"] is None:
            return float("nan")
        return result["path_lag"] + channel.MF_CENTRE - result["fp_true"] / 64.0
    return result["path_lag"] + channel.MF_CENTRE - result["fp"] / 64.0


def pick_condition(twin, true):
    """Name of the counting condition from the two tests."""
    if twin and true:
        return "both"
    return "twin" if twin else "true" if true else None


def condition(result):
    """Which counting condition an attacked frame meets: twin, true, both, or None."""
    shift = shift_samples(result)
    early = ahead(result)
    return pick_condition(shift is not None and shift >= MOVE_LEAST, early >= MOVE_LEAST)


def host_condition(twin, attacked, path_lag):
    """Counting condition of the host's candidates on the twin and the attacked frame."""
    if attacked is None:
        return None
    return pick_condition(twin is not None and twin["fp"] - attacked["fp"] >= MOVE_LEAST,
                          path_lag + channel.MF_CENTRE - attacked["fp"] >= MOVE_LEAST)


def moved(result):
    return result.get("condition", condition(result)) is not None


def verdict(data, desc):
    """Reason bits of the specified checker at the first path under the fields of desc."""
    rec = data["record"]
    if rec["STATUS"] != fd.ST_OK:
        return 1 << fd.RSN_NO_PATH
    i = data["L"] - data["base"]
    if "pe" not in data or i < desc["EARLY_SPAN"]:
        return 1 << fd.RSN_OUTSIDE
    e_lags = np.zeros(64, dtype=np.int64)
    for k in range(desc["EARLY_SPAN"] + 1):
        e_lags[i - k] = data["e"][k]
    t_i = np.zeros(64, dtype=np.int64)
    t_q = np.zeros(64, dtype=np.int64)
    t_i[i], t_q[i] = data["t"]
    c_i = np.zeros((64, 64), dtype=np.int64)
    c_q = np.zeros((64, 64), dtype=np.int64)
    c_i[:, i] = data["c_i"]
    c_q[:, i] = data["c_q"]
    cnt = np.zeros(64, dtype=np.int64)
    cnt[i] = over_count(data, desc["OVR_THR"])
    acc = {"T_I": t_i, "T_Q": t_q, "E": e_lags, "C_I": c_i, "C_Q": c_q, "CNT": cnt}
    return core.checker_metrics(acc, desc, data["L"], data["base"], rec["N"])["REASON"]


def expected_reason(data, desc, sigma=NOISE_SIGMA):
    """Reason bits re-evaluated from the saved checker values under the fields of desc.

    With SPAN_EN set the span tests are formed again from the saved lag values, and a
    span that leaves the checked lags reports OUTSIDE alone, as the record does.
    """
    if not desc.get("SPAN_EN"):
        return verdict(data, desc)
    reason = span_reason(data, desc, SPAN_POLICY, sigma)[0]
    if reason >> fd.RSN_OUTSIDE & 1:
        return 1 << fd.RSN_OUTSIDE
    return reason


def test_names():
    """Names of the tests whose reason bits the measured checker sets."""
    names = dict(TEST_NAMES)
    if SPAN:
        names.update({fd.RSN_SPAN: "span lags", fd.RSN_PRE: "earlier lags",
                      fd.RSN_WEAK: "weak first path"})
    return names


def over_count(data, threshold):
    """Pulses with pe above threshold; exact for thresholds above the kept values."""
    pe = data["pe"]
    return int(len(pe) - np.searchsorted(pe, threshold, side="right"))


def collect(seed, kind, wanted, max_pulses, pool, log, condition=None):
    """Draw frames in index order until wanted of them meet condition."""
    results = []
    done = 0
    batch = max(64, wanted // 4)
    start = time.time()
    while True:
        work = [(k, seed, kind, max_pulses) for k in range(done, done + batch)]
        for result in pool.imap_unordered(one_frame, work, chunksize=4):
            results.append(result)
        done += batch
        results.sort(key=lambda r: r["index"])
        hits = [r for r in results if condition is None or condition(r)]
        log("  %s: %d drawn, %d counted (%.0f s)" % (ATTACK_NAMES.get(kind, "legitimate"), done,
                                                  len(hits), time.time() - start))
        if len(hits) >= wanted:
            last = hits[wanted - 1]["index"]
            return [r for r in results if r["index"] <= last], hits[:wanted]
        rate = max(len(hits), 1) / float(done)
        batch = int(min(max(64, (wanted - len(hits)) / rate * 1.1), 8 * wanted))


def bin_index(value, edges):
    """Bin of value, with the top edge in the last bin."""
    return min(max(int(np.searchsorted(edges, value, side="right")) - 1, 0), len(edges) - 2)


def bin_names(edges):
    return ["%+d..%+d" % pair for pair in zip(edges[:-1], edges[1:])]


def config_name(desc):
    return "S%d" % (4 << desc["SPACING"])


def print_grid(title, rows):
    """Missed over counted frames by SNR (rows) and attacker power (columns)."""
    print("  %s, missed/counted by SNR (dB) and attacker power (dB):" % title)
    print("    %-10s" % "SNR" + "".join("%12s" % c for c in bin_names(ATTACK_BINS)))
    for row, label in enumerate(bin_names(SNR_BINS)):
        cells = []
        for column in range(len(ATTACK_BINS) - 1):
            chosen = [r for r in rows if bin_index(r["snr"], SNR_BINS) == row
                      and bin_index(r["attack_db"], ATTACK_BINS) == column]
            missed = sum(1 for r in chosen if r["reason"] == 0)
            cells.append("%d/%d" % (missed, len(chosen)))
        print("    %-10s" % label + "".join("%12s" % c for c in cells))


def print_spread(title, rows, bad):
    """Counts of bad over all frames by spacing, segments and placement."""
    groups = {}
    for r in rows:
        d = r["desc"]
        key = "spacing %2d chips, %d seg, place %d" % (4 << d["SPACING"], d["NSEG"] + 1,
                                                       d["PLACE"])
        total, count = groups.get(key, (0, 0))
        groups[key] = (total + 1, count + int(bad(r)))
    print("  %s by configuration:" % title)
    for key in sorted(groups):
        print("    %-36s %d of %d" % (key, groups[key][1], groups[key][0]))


def print_variants(rows, drawn):
    """Drawn, counted and detected frames of each early-detect/late-commit variant."""
    print("  by variant:")
    for variant in EDLC_SHARES:
        chosen = [r for r in rows if r.get("variant") == variant]
        caught = sum(1 for r in chosen if r["reason"])
        early = sum(1 for r in chosen if ahead(r) >= MOVE_LEAST)
        print("    %-36s %s drawn, %d counted, %d detected, %d with the first path %.1f "
              "samples or more ahead of the true peak" % (
                  VARIANT_NAMES[variant], drawn.get(variant, "?"), len(chosen), caught, early,
                  MOVE_LEAST))


def binomial_tails(total, p):
    """P(X <= k) and P(X >= k) for every k, X binomial with total trials."""
    k = np.arange(total + 1)
    log_fact = np.concatenate(([0.0], np.cumsum(np.log(np.arange(1, total + 1)))))
    log_pmf = log_fact[total] - log_fact[k] - log_fact[total - k] + \
        k * math.log(p) + (total - k) * math.log1p(-p)
    pmf = np.exp(log_pmf)
    return np.cumsum(pmf), np.cumsum(pmf[::-1])[::-1]


def interval(count, total, confidence=CONFIDENCE):
    """Two-sided Clopper-Pearson interval of a share of count in total."""
    alpha = (1.0 - confidence) / 2.0

    # Bisect on p, where P(X >= count) rises and P(X <= count) falls with p
    def solve(excess):
        low, high = 0.0, 1.0
        for _ in range(60):
            middle = (low + high) / 2.0
            if excess(middle) < 0:
                low = middle
            else:
                high = middle
        return (low + high) / 2.0

    lower = 0.0 if count == 0 else solve(lambda p: binomial_tails(total, p)[1][count] - alpha)
    upper = 1.0 if count == total else solve(lambda p: alpha - binomial_tails(total, p)[0][count])
    return lower, upper


def rate_text(count, total):
    """count of total with its share and 95% interval."""
    if not total:
        return "0 of 0"
    lower, upper = interval(count, total)
    return "%d of %d (%.2f%%, 95%% interval %.2f%% to %.2f%%)" % (
        count, total, 100.0 * count / total, 100.0 * lower, 100.0 * upper)


def target_line(name, count, total, target, at_most, decide=True):
    """Print one target with its interval; it is decided only when decide is set."""
    bound = "at most" if at_most else "at least"
    if total == 0:
        print("%s: not measured (no counted frame), target %s %.2f%%: MISS" % (
            name, bound, 100 * target))
        return False
    rate = count / total
    met = rate <= target if at_most else rate >= target
    verdict = ("PASS" if met else "MISS") if decide else \
        "not decided, the target is decided on %d frames of each kind" % DECIDING_FRAMES
    print("%s: %s, target %s %.2f%%: %s" % (name, rate_text(count, total), bound,
                                            100 * target, verdict))
    return met


def band_groups(rows, field, edges, unit=""):
    """Named groups of rows by bands of one field."""
    return [("%s %s%s" % (field, name, unit),
             [r for r in rows if bin_index(r[field], edges) == b])
            for b, name in enumerate(bin_names(edges))]


def pulse_groups(rows):
    return [("N %d to %d" % (low, high - 1),
             [r for r in rows if low <= checked_count(r["desc"]) < high])
            for low, high in zip(PULSE_BINS[:-1], PULSE_BINS[1:])]


def spacing_groups(rows):
    return [("spacing %d chips" % (4 << spacing),
             [r for r in rows if r["desc"]["SPACING"] == spacing]) for spacing in range(3)]


def condition_groups(rows, key="condition"):
    return [(CONDITION_NAMES[name], [r for r in rows if r.get(key) == name])
            for name in CONDITIONS]


def far_groups(rows):
    return [("with a far path", [r for r in rows if r.get("far")]),
            ("without a far path", [r for r in rows if not r.get("far")])]


def print_groups(title, groups, bad):
    """Print the frames that bad holds for, over each group with any frame."""
    print("  %s:" % title)
    for name, rows in groups:
        if rows:
            print("    %-36s %s" % (name, rate_text(sum(1 for r in rows if bad(r)), len(rows))))


def print_detection(kind, rows):
    """Detection of one attack by power, SNR, N, spacing, variant and counting condition."""
    caught = lambda r: r["reason"] != 0
    print_groups("%s detected by attacker power" % ATTACK_NAMES[kind],
                 band_groups(rows, "attack_db", ATTACK_BINS, " dB"), caught)
    print_groups("by SNR", band_groups(rows, "snr", SNR_BINS, " dB"), caught)
    print_groups("by N", pulse_groups(rows), caught)
    print_groups("by spacing", spacing_groups(rows), caught)
    if kind == "edlc":
        print_groups("by variant", [(VARIANT_NAMES[v], [r for r in rows if r.get("variant") == v])
                                    for v in EDLC_SHARES], caught)
    if kind == "delayed":
        print_groups("by copies", [("%d copies" % c, [r for r in rows if r.get("copies") == c])
                                   for c in range(COPY_COUNT[0], COPY_COUNT[1] + 1)], caught)
    print_groups("by counting condition", condition_groups(rows), caught)
    print_groups("by channel", far_groups(rows), caught)

    # Misses by cause
    misses = [r for r in rows if not r["reason"]]
    twin_only = [r for r in misses if r.get("condition") == "twin"]
    late = [r for r in twin_only if ahead(r) is not None and ahead(r) < 0.0]
    print("  misses by cause: %d in all, %d ahead of the twin only (%d of them behind the true "
          "path, a late twin moved back), %d ahead of the true path only (the twin itself "
          "early), %d ahead of both" % (
              len(misses), len(twin_only), len(late),
              sum(1 for r in misses if r.get("condition") == "true"),
              sum(1 for r in misses if r.get("condition") == "both")))


def print_pulse_bins(legit, attacks):
    """False alarms and misses by the number of checked pulses N."""
    print("by checked pulses N (false alarms of legitimate frames with a path, misses):")
    for low, high in zip(PULSE_BINS[:-1], PULSE_BINS[1:]):
        def chosen(rows):
            return [r for r in rows if low <= checked_count(r["desc"]) < high]
        rows = chosen(legit)
        cells = ["false alarms %d of %d" % (sum(1 for r in rows if r["reason"]), len(rows))]
        for kind in KINDS[1:]:
            rows = chosen(attacks[kind])
            cells.append("%s missed %d of %d" % (ATTACK_NAMES[kind],
                                                 sum(1 for r in rows if not r["reason"]),
                                                 len(rows)))
        print("  N %5d to %5d: %s" % (low, high - 1, ", ".join(cells)))


def noise_error_sweep(legit, attacks):
    """Rates when the modem's noise estimate is off by a few tenths of a dB."""
    taps = mf_taps()
    print("against an error in the modem's noise estimate (fields recomputed by the policy):")
    for error in NOISE_ERRORS:
        sigma = NOISE_SIGMA * 10 ** (error / 20.0)
        cells = []
        for kind, rows in [("legit", legit)] + [(k, attacks[k]) for k in KINDS[1:]]:
            rejected = 0
            for r in rows:
                desc = dict(r["desc"])
                frame_fields(desc, taps, sigma, span=SPAN)
                rejected += int(expected_reason(r["data"], desc, sigma) != 0)
            if kind == "legit":
                cells.append("false alarms %d of %d" % (rejected, len(rows)))
            else:
                cells.append("%s detected %d of %d" % (ATTACK_NAMES[kind], rejected, len(rows)))
        print("  %+.1f dB: %s" % (error, ", ".join(cells)))


def contributions(legit, attacks):
    """Detections lost with each test alone switched off, and false alarms it alone causes."""
    print("what each test adds (R = reason bits of the record):")
    for bit, name in sorted(test_names().items()):
        alone = sum(1 for r in legit if r["reason"] == 1 << bit)
        lost = []
        for kind in KINDS[1:]:
            lost.append("%s %d" % (ATTACK_NAMES[kind], sum(
                1 for r in attacks[kind] if r["reason"] == 1 << bit)))
        print("  %-17s alone rejects %d legitimate frames; switched off, loses %s" % (
            name, alone, ", ".join(lost)))


def summarise(legit, drawn, attacks, reevaluate=False, decide=True):
    """Print the rates; return whether every target is met and the failing counts.

    The counts are the false alarms and the misses of each attack kind.
    """
    passed = True
    taps = mf_taps()
    extra = [k for k in EXTRA_KINDS if attacks.get(k)]

    # Check that the model's verdicts match the re-evaluated ones
    mismatches = 0
    for r in legit + [a for kind in KINDS[1:] + tuple(extra) for a in attacks[kind]]:
        data = r["data"]
        if reevaluate:
            frame_fields(r["desc"], taps, span=SPAN)
            r["reason"] = expected_reason(data, r["desc"])
            continue
        model = data["record"].get("REASON", 1 << fd.RSN_NO_PATH)
        if model != expected_reason(data, r["desc"]):
            mismatches += 1
        r["reason"] = model
    if reevaluate:
        print("verdicts re-evaluated from the saved checker values under the policy above")
    elif mismatches:
        print("re-evaluated verdicts differ from the model in %d frames" % mismatches)
        passed = False
    else:
        print("re-evaluated verdicts match the model in every frame")

    # False alarms over frames with a first path
    found = [r for r in legit if r["data"]["record"]["STATUS"] == fd.ST_OK]
    alarms = [r for r in found if r["reason"]]
    reasons = {}
    for r in alarms:
        reasons[r["reason"]] = reasons.get(r["reason"], 0) + 1
    print("legitimate frames %d, %d with no path, false alarms %s, reasons %s" % (
        len(legit), len(legit) - len(found), rate_text(len(alarms), len(found)),
        ", ".join("%02x x%d" % kv for kv in sorted(reasons.items())) or "none"))
    print("  %d frames with a far path (share %.2f), residual carrier error within %.0f ppb" % (
        sum(1 for r in legit if r.get("far")), FAR_SHARE, SPAN_RESIDUAL_PPB))
    alarm = lambda r: r["reason"] != 0
    print_groups("false alarms by SNR", band_groups(found, "snr", SNR_BINS, " dB"), alarm)
    print_groups("by N", pulse_groups(found), alarm)
    print_groups("by spacing", spacing_groups(found), alarm)
    print_groups("by channel", far_groups(found), alarm)
    print_spread("false alarms", found, alarm)
    lines = [("false alarms", len(alarms), len(found), FALSE_ALARM_LIMIT, True)]
    counts = {"legit": len(alarms)}

    # Detection, the target kinds first
    for kind in KINDS[1:] + tuple(extra):
        rows = attacks[kind]
        print("%s: %d frames drawn, %d counted (first path %.1f samples or more ahead of the "
              "twin's or of the true first path), %s" % (
                  ATTACK_NAMES[kind], drawn.get(kind, 0), len(rows), MOVE_LEAST,
                  ", ".join("%d %s" % (sum(1 for r in rows if r.get("condition") == c),
                                       CONDITION_NAMES[c]) for c in CONDITIONS)))
        shifts = [v for v in (shift_samples(r) for r in rows) if v is not None]
        if shifts:
            print("  ahead of the twin by %.2f to %.2f samples, median %.2f" % (
                min(shifts), max(shifts), float(np.median(shifts))))
        print("  detected %s" % rate_text(sum(1 for r in rows if r["reason"]), len(rows)))
        print_detection(kind, rows)
        print_grid(ATTACK_NAMES[kind], rows)
        print_spread("missed", rows, lambda r: r["reason"] == 0)
        if kind == "edlc":
            print_variants(rows, drawn.get("variants", {}))
        misses = [r for r in rows if r["reason"] == 0]
        for r in misses[:20]:
            d = r["desc"]
            twin = shift_samples(r)
            print("  missed: frame %d, S%d, N %d, SNR %+.1f dB, attacker %+.1f dB, %s ahead of "
                  "the twin, %.2f ahead of the true path" % (
                      r["index"], 4 << d["SPACING"], checked_count(d), r["snr"], r["attack_db"],
                      "no twin path" if twin is None else "%.2f" % twin, ahead(r)))
        counts[kind] = len(misses)
        if kind in KINDS:
            lines.append(("%s detection" % ATTACK_NAMES[kind], len(rows) - len(misses),
                          len(rows), DETECTION_TARGET, False))
        else:
            print("%s detection (no target, reported apart): %s" % (
                ATTACK_NAMES[kind], rate_text(len(rows) - len(misses), len(rows))))
    counts["mismatches"] = 0 if reevaluate else mismatches
    contributions(found, attacks)
    print_pulse_bins(found, attacks)
    noise_error_sweep(found, attacks)

    for line in lines:
        passed &= target_line(*line, decide=decide)
    return passed, counts


def span_rows(rows, policy, inband, sigma=NOISE_SIGMA):
    """Attach the reason with the span tests, the failing lags and the deviations."""
    exact = dict(policy, MARGIN_DB=0.0)
    for r in rows:
        r["span_reason"], r["span_fail"], _ = span_reason(r["data"], r["desc"], policy, sigma,
                                                          inband=inband)

        # Keep the unexplained energy with the exact noise, without the host's margin
        r["span_dev"] = span_reason(r["data"], r["desc"], exact, sigma, inband=inband)[2]
        r["span_dev_raw"] = span_reason(r["data"], r["desc"], exact, sigma, inband=inband,
                                        raw=True)[2]


def share(rows, bad):
    return rate_text(sum(1 for r in rows if bad(r)), len(rows))


def summarise_span(legit, attacks, policy, inband=False, decide=True):
    """Rates of the checks with the span tests added, and the alias predictor's spread."""
    found = [r for r in legit if r["data"]["record"]["STATUS"] == fd.ST_OK]
    kinds = KINDS[1:] + tuple(k for k in EXTRA_KINDS if attacks.get(k))
    span_rows(found, policy, inband)
    for kind in kinds:
        span_rows(attacks[kind], policy, inband)
    print("span study policy: %s" % ", ".join("%s %s" % kv for kv in sorted(policy.items())))
    print("noise: %s" % ("in-band from four reference lags, capped %.1f dB above the host's" %
                         NOISE_CAP_DB if inband else "the host's estimate"))

    # Predictor bias and spread on legitimate frames
    for key, name in (("span_dev_raw", "class amplitudes as read"),
                      ("span_dev", "sidelobes removed")):
        print("unexplained energy on legitimate frames with the exact noise, %s, in noise "
              "deviations sqrt(N) * pe_noise:" % name)
        for k in range(policy["CHK_SPAN"] + 1):
            for spacing in range(3):
                values = [r[key][k] for r in found if r["desc"]["SPACING"] == spacing
                          and len(r[key]) > k]
                if values:
                    print("  F + %d, spacing %2d: mean %+.2f, std %.2f, 99th percentile %+.2f, "
                          "smallest %+.2f, largest %+.2f over %d frames" % (
                              k, 4 << spacing, np.mean(values), np.std(values),
                              np.percentile(values, 99), np.min(values), np.max(values),
                              len(values)))

    # False alarms by N band and spacing
    alarm = lambda r: r["span_reason"] != 0
    print("false alarms with the span tests: %s (span tests alone %s)" % (
        share(found, alarm), share(found, lambda r: r["span_reason"] & ~SPAN_BITS == 0
                                    and r["span_reason"] != 0)))
    for low, high in zip(PULSE_BINS[:-1], PULSE_BINS[1:]):
        rows = [r for r in found if low <= checked_count(r["desc"]) < high]
        if rows:
            print("  N %5d to %5d: %s" % (low, high - 1, share(rows, alarm)))
    for spacing in range(3):
        rows = [r for r in found if r["desc"]["SPACING"] == spacing]
        print("  spacing %2d chips: %s" % (4 << spacing, share(rows, alarm)))

    print_groups("false alarms by channel", far_groups(found), alarm)

    # Detection by attacker power, SNR, N, spacing, variant and counting condition
    caught = lambda r: r["span_reason"] != 0
    for kind in kinds:
        rows = attacks[kind]
        print("%s with the span tests: detected %s" % (ATTACK_NAMES[kind], share(rows, caught)))
        print_groups("by counting condition", condition_groups(rows), caught)
        print_groups("by channel", far_groups(rows), caught)
        for label, index, edges in (("attacker", "attack_db", ATTACK_BINS),
                                    ("SNR", "snr", SNR_BINS)):
            for b, name in enumerate(bin_names(edges)):
                chosen = [r for r in rows if bin_index(r[index], edges) == b]
                print("  %s %s dB: %s" % (label, name, share(chosen, caught)))
        for low, high in zip(PULSE_BINS[:-1], PULSE_BINS[1:]):
            chosen = [r for r in rows if low <= checked_count(r["desc"]) < high]
            if chosen:
                print("  N %5d to %5d: %s" % (low, high - 1, share(chosen, caught)))
        for spacing in range(3):
            chosen = [r for r in rows if r["desc"]["SPACING"] == spacing]
            print("  spacing %2d chips: %s" % (4 << spacing, share(chosen, caught)))
        if kind == "edlc":
            for variant in EDLC_SHARES:
                chosen = [r for r in rows if r.get("variant") == variant]
                print("  %s: %s" % (VARIANT_NAMES[variant], share(chosen, caught)))
        misses = [r for r in rows if r["span_reason"] == 0]
        for r in misses[:12]:
            d = r["desc"]
            dev = r["span_dev"]
            print("  missed: frame %d, %s, S%d, N %d, SNR %+.1f dB, attacker %+.1f dB, "
                  "moved %.2f, %.2f ahead of the true peak, unexplained %s deviations" % (
                      r["index"], VARIANT_NAMES.get(r.get("variant"), "Cicada"),
                      4 << d["SPACING"], checked_count(d), r["snr"], r["attack_db"],
                      shift_samples(r), ahead(r), " ".join("%+.1f" % v for v in dev)))
        early = [r for r in rows if ahead(r) >= MOVE_LEAST]
        print("  frames whose first path lies %.1f samples or more ahead of the true peak: "
              "detected %s" % (MOVE_LEAST, share(early, caught)))
        late = [r for r in misses if ahead(r) < MOVE_LEAST]
        print("  misses by cause: %d with the first path less than %.1f samples ahead of the "
              "true peak (a late first path moved back), %d with F at B + 56 to B + 59, where "
              "the study keeps no span values, %d ahead by %.1f samples or more" % (
                  len(late), MOVE_LEAST, sum(1 for r in misses if not r["span_dev"]),
                  sum(1 for r in misses if ahead(r) >= MOVE_LEAST and r["span_dev"]),
                  MOVE_LEAST))
        if misses:
            largest = [max(r["span_dev"]) if r["span_dev"] else float("nan") for r in misses]
            print("  misses, largest unexplained energy over the span with the exact noise, in "
                  "noise deviations: "
                  "median %.2f, 90th percentile %.2f" % (np.nanmedian(largest),
                                                          np.nanpercentile(largest, 90)))

    # Over-energy count across the span alone, and the span tests without the sidelobe removal
    if not inband:
        for name, other, raw in (("over-energy count across the span alone", SPAN_COUNT, False),
                                 ("class amplitudes as read", policy, True)):
            cells = []
            for kind, rows in [("legit", found)] + [(k, attacks[k]) for k in KINDS[1:]]:
                hits = sum(1 for r in rows if span_reason(r["data"], r["desc"], other,
                                                          raw=raw)[0])
                cells.append("%s %s" % ("false alarms" if kind == "legit" else
                                        ATTACK_NAMES[kind] + " detected",
                                        "%d of %d" % (hits, len(rows))))
            print("%s: %s" % (name, ", ".join(cells)))

    # Verify build at the host's floating-point first path
    if not inband:
        verify_rates(legit, attacks, policy)

    # What each test adds
    print("what each test adds with the span tests:")
    names = dict(TEST_NAMES)
    names[RSN_SPAN] = "span lags"
    names[fd.RSN_PRE] = "earlier lags"
    names[fd.RSN_WEAK] = "weak first path"
    for bit, name in sorted(names.items()):
        lost = ["%s %d" % (ATTACK_NAMES[kind], sum(1 for r in attacks[kind]
                                                    if r["span_reason"] == 1 << bit))
                for kind in KINDS[1:]]
        print("  %-17s alone rejects %d legitimate frames; switched off, loses %s" % (
            name, sum(1 for r in found if r["span_reason"] == 1 << bit), ", ".join(lost)))

    # Narrow first-path test, which reports under SPAN
    if not inband and policy.get("NARROW_FRAC"):
        plain = dict(policy, NARROW_FRAC=0)
        without = lambda r: span_reason(r["data"], r["desc"], plain)[0]
        lost = ["%s %d" % (ATTACK_NAMES[kind], sum(1 for r in attacks[kind]
                                                    if r["span_reason"] and not without(r)))
                for kind in kinds]
        print("  %-17s alone rejects %d legitimate frames; switched off, loses %s" % (
            "narrow first path", sum(1 for r in found if r["span_reason"] and not without(r)),
            ", ".join(lost)))

    # Error in the noise estimate
    print("span tests against an error in the noise estimate:")
    for error in NOISE_ERRORS:
        sigma = NOISE_SIGMA * 10 ** (error / 20.0)
        cells = []
        for kind, rows in [("legit", found)] + [(k, attacks[k]) for k in KINDS[1:]]:
            hits = 0
            for r in rows:
                desc = dict(r["desc"])
                frame_fields(desc, mf_taps(), sigma)
                hits += int(span_reason(r["data"], desc, policy, sigma, inband=inband)[0] != 0)
            cells.append("%s %d of %d" % ("false alarms" if kind == "legit" else
                                          ATTACK_NAMES[kind] + " detected", hits, len(rows)))
        print("  %+.1f dB: %s" % (error, ", ".join(cells)))

    mode = "in-band noise" if inband else "host noise"
    passed = target_line("span study, %s, false alarms" % mode, sum(1 for r in found if alarm(r)),
                         len(found), FALSE_ALARM_LIMIT, True, decide)
    for kind in KINDS[1:]:
        rows = attacks[kind]
        passed &= target_line("span study, %s, %s detection" % (mode, ATTACK_NAMES[kind]),
                              sum(1 for r in rows if caught(r)), len(rows),
                              DETECTION_TARGET, False, decide)
    for kind in kinds[len(KINDS) - 1:]:
        print("span study, %s, %s detection (no target, reported apart): %s" % (
            mode, ATTACK_NAMES[kind], share(attacks[kind], caught)))
    return passed


def verify_rates(legit, attacks, policy):
    """Verify build: the tests at the host's candidate, with the host's alias terms.

    The host takes its candidate through its own unconfined filter, so an
    attacked frame counts here when that candidate moves, commit-only frames
    included. The host withholds a candidate that fails its own sidelobe-free
    rule, and such a frame counts as rejected.
    """
    print("verify build, register placement only, tests at the host's floating-point "
          "first path through all 16 MF taps, with the host's alias terms and its own "
          "sidelobe-free rule at SLF %d sixteenths of its threshold:" % policy["SLF"])
    verify = attacks.get("verify", {})
    groups = [("legit", legit)] + [(k, verify.get(k, [])) for k in KINDS[1:] + EXTRA_KINDS]
    if any("verify" not in r["data"] for _, rows in groups for r in rows
           if not r["desc"]["PLACE"] and "data" in r):
        print("  not measured: the saved frames hold no checker values at the host's "
              "candidate, so run them again")
        return
    block_only = dict(policy, HOST_SLF=False)
    for kind, rows in groups:
        chosen = [r for r in rows if not r["desc"]["PLACE"]]
        if kind != "legit" and not chosen:
            continue
        missing = [r for r in chosen if r["data"]["verify"] is None]
        chosen = [r for r in chosen if r["data"]["verify"] is not None]
        moved_lag = sum(1 for r in chosen if r["data"]["verify"]["L"] != r["data"].get("L"))
        apart = [r for r in chosen if not 0 <= r["data"].get("L", -1) - r["data"]["base"] < 64]
        for r in chosen:
            r["verify_reason"] = span_reason(r["data"], r["desc"], policy, verify=True)[0]
            r["verify_block"] = span_reason(r["data"], r["desc"], block_only, verify=True)[0]
        bad = (lambda r: r["verify_reason"] != 0)
        name = ATTACK_NAMES.get(kind, "legitimate")
        print("  %s: %s rejected (%d by the block, %d withheld by the host alone), "
              "%d with the host's lag not the model's, %d whose block first path is missing "
              "or outside the block's checked lags (%d of them pass at the candidate), "
              "%d with no host candidate (left out)" % (
                  name, rate_text(sum(1 for r in chosen if bad(r)), len(chosen)),
                  sum(1 for r in chosen if r["verify_block"]),
                  sum(1 for r in chosen if r["verify_reason"] == HOST_WITHHELD),
                  moved_lag, len(apart), sum(1 for r in apart if not bad(r)), len(missing)))
        if kind == "legit":
            continue
        print_groups("by counting condition of the host's candidate",
                     condition_groups(chosen, "verify_condition"), bad)
        if kind == "edlc":
            print_groups("by variant", [(VARIANT_NAMES[v], [r for r in chosen
                                                            if r.get("variant") == v])
                                        for v in EDLC_SHARES], bad)
            commit_report([r for r in chosen if r.get("variant") == "commit_only"])

    # Sweep the host's sidelobe-free fraction
    print("  host's sidelobe-free rule against its fraction SLF (rejected with the block's "
          "tests):")
    for slf in HOST_SLF_SWEEP:
        swept = dict(policy, SLF=slf)
        cells = []
        for kind, rows in groups:
            chosen = [r for r in rows if not r["desc"]["PLACE"] and r["data"]["verify"]]
            if kind != "legit" and not chosen:
                continue
            hits = sum(1 for r in chosen if span_reason(r["data"], r["desc"], swept,
                                                        verify=True)[0])
            cells.append("%s %d of %d" % ("false alarms" if kind == "legit" else
                                          ATTACK_NAMES[kind] + " rejected", hits, len(chosen)))
        print("    SLF %2d: %s" % (slf, ", ".join(cells)))


def host_ahead(result):
    """How far the host's attacked candidate lies ahead of the true first path, in samples."""
    return result["path_lag"] + channel.MF_CENTRE - result["host_fp"]["fp"]


def commit_report(rows):
    """Where the host's candidate of each counted commit-only frame lies."""
    if not rows:
        return
    print("  commit-only frames, host's candidate against its twin and the true first path:")
    for r in rows:
        twin = r.get("host_twin")
        print("    frame %d, S%d, N %d, SNR %+.1f dB, attacker %+.1f dB, %s, %s ahead of the "
              "twin, %.2f ahead of the true path, sidelobe-free %.2f sixteenths of THR, "
              "reason %05x" % (
                  r["index"], 4 << r["desc"]["SPACING"], checked_count(r["desc"]), r["snr"],
                  r["attack_db"], CONDITION_NAMES.get(r["verify_condition"]),
                  "no twin path" if twin is None else "%.2f" % (twin["fp"] - r["host_fp"]["fp"]),
                  host_ahead(r), 16.0 * r["data"]["verify"]["SLF_ENERGY"]
                  / r["data"]["verify"]["THR_FULL"], r["verify_reason"]))
    near = [r for r in rows if abs(host_ahead(r)) < 1.0]
    print("  %d of %d commit-only frames have the host's candidate within a sample of the true "
          "path, %d of them counted against the twin alone" % (
              len(near), len(rows), sum(1 for r in near if r["verify_condition"] == "twin")))


def run(seed, frames, max_pulses, jobs, log, kinds=KINDS + EXTRA_KINDS, extra_frames=None):
    """Legitimate frames and attacked frames of each kind, for one seed set.

    attacks also holds, under "verify", the drawn frames of each kind that
    the verify build's host candidate counts.
    """
    with multiprocessing.Pool(jobs) as pool:
        legit = []
        if "legit" in kinds:
            log("seed set %d: %d legitimate frames" % (seed, frames))
            legit, _ = collect(seed, "legit", frames, max_pulses, pool, log)
        drawn = {kind: 0 for kind in KINDS[1:] + EXTRA_KINDS}
        attacks = {kind: [] for kind in KINDS[1:] + EXTRA_KINDS}
        attacks["verify"] = {}
        for kind in [k for k in KINDS[1:] + EXTRA_KINDS if k in kinds]:
            wanted = frames if kind in KINDS or extra_frames is None else extra_frames
            log("seed set %d: drawing %s frames until %d count" % (
                seed, ATTACK_NAMES[kind], wanted))
            results, hits = collect(seed, kind, wanted, max_pulses, pool, log, moved)
            drawn[kind] = len(results)
            if kind == "edlc":
                drawn["variants"] = {v: sum(1 for r in results if r["variant"] == v)
                                     for v in EDLC_SHARES}
            attacks[kind] = hits
            attacks["verify"][kind] = [r for r in results if r.get("verify_condition")]
    return legit, drawn, attacks


def parse_limits(text):
    """Failing counts of a regression run, as kind=count pairs."""
    limits = {}
    for item in text.split(","):
        kind, count = item.split("=")
        if kind not in KIND_CODES:
            raise ValueError("unknown kind %s" % kind)
        limits[kind] = int(count)
    return limits


def regression(counts, limits):
    """Compare false alarms and misses with their stated limits; every limit must be met."""
    passed = True
    for kind, limit in sorted(limits.items(), key=lambda kv: KIND_CODES[kv[0]]):
        name = "false alarms" if kind == "legit" else "%s misses" % ATTACK_NAMES[kind]
        if kind not in counts:
            print("regression, %s: not measured: FAIL" % name)
            passed = False
            continue
        good = counts[kind] <= limit
        print("regression, %s: %d, at most %d: %s" % (name, counts[kind], limit,
                                                     "ok" if good else "FAIL"))
        passed &= good
    return passed


def default_jobs():
    """Worker processes: every core this process may run on but one, and at least one."""
    return max(1, len(os.sched_getaffinity(0)) - 1)


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--frames", type=int, default=2000,
                        help="legitimate frames, and counted attacked frames of each kind")
    parser.add_argument("--seed", type=int, default=MEASURE_SEED)
    parser.add_argument("--max-pulses", type=int, default=CI_PULSES)
    parser.add_argument("--jobs", type=int, default=default_jobs())
    parser.add_argument("--save", help="pickle the per-frame results here")
    parser.add_argument("--load", help="summarise pickled results instead of running frames")
    parser.add_argument("--grouped", action="store_true",
                        help="use the per-group policy of the second attempt")
    parser.add_argument("--reevaluate", action="store_true",
                        help="with --load, apply the current policy to the saved values")
    parser.add_argument("--no-span", action="store_true",
                        help="measure the tests at F alone, with all 16 MF taps")
    parser.add_argument("--inline-only", action="store_true",
                        help="leave out the verify build and the span study, to save time")
    parser.add_argument("--inband", action="store_true",
                        help="also rate the span tests with an in-band noise estimate")
    parser.add_argument("--kinds", default=",".join(KINDS + EXTRA_KINDS),
                        help="kinds of frame to draw, of %s" % ", ".join(KINDS + EXTRA_KINDS))
    parser.add_argument("--extra-frames", type=int,
                        help="counted frames of the attacks without a target (default --frames)")
    parser.add_argument("--regression",
                        help="pass when the false alarms (legit) and misses of each kind are "
                        "at most these, for example legit=4,cicada=60")
    parser.add_argument("--reach", action="store_true",
                        help="with --no-span, confine the MF taps to taps 6 to 9")
    args = parser.parse_args(argv)

    def log(text):
        print(text, flush=True)

    global SPAN, REACH, VERIFY
    SPAN = not args.no_span
    VERIFY = not args.inline_only
    REACH = SPAN or args.reach
    start = time.time()
    formula_ok = check_noise_pe()
    if args.load:
        with open(args.load, "rb") as source:
            legit, drawn, attacks = pickle.load(source)
        log("loaded results from %s" % args.load)
    else:
        use = "measurement" if args.seed != TUNE_SEED else "tuning"
        log("%s run: seed set %d, at most %d pulses, %d processes" % (
            use, args.seed, args.max_pulses, args.jobs))
        legit, drawn, attacks = run(args.seed, args.frames, args.max_pulses, args.jobs, log,
                                    args.kinds.split(","), args.extra_frames)
        if args.save:
            with open(args.save, "wb") as out:
                pickle.dump((legit, drawn, attacks), out)
        log("frames run in %.0f s" % (time.time() - start))
    if args.seed == TUNE_SEED:
        log("note: seed set %d is the tuning set; the thresholds were chosen on it" % TUNE_SEED)
    global GROUPED
    GROUPED = args.grouped
    if GROUPED:
        for group in sorted(POLICIES):
            log("host policy, spacing code %d, N %s %d: %s" % (
                group[0], "at least" if group[1] else "under", POLICY_SPLIT,
                ", ".join("%s %d" % kv for kv in sorted(POLICIES[group].items()))))
    else:
        log("host policy %s" % ", ".join("%s %d" % kv for kv in sorted(POLICY.items())))
    if SPAN:
        log("span policy %s" % ", ".join("%s %s" % kv for kv in sorted(SPAN_POLICY.items())))
    log("MF taps %s" % ("6 to 9" if REACH else "0 to 15"))
    log("noise sigma %.1f LSB" % NOISE_SIGMA)
    frames = min([len(legit)] + [len(attacks[k]) for k in KINDS[1:]])
    decide = frames >= DECIDING_FRAMES and not args.regression
    met, counts = summarise(legit, drawn, attacks, args.reevaluate and bool(args.load), decide)
    if args.regression:
        passed = regression(counts, parse_limits(args.regression)) and formula_ok and \
            counts["mismatches"] == 0
    elif decide:
        passed = met and formula_ok
    else:
        print("targets not decided: %d frames of each kind, %d needed" % (frames, DECIDING_FRAMES))
        passed = False
    if SPAN and VERIFY:
        summarise_span(legit, attacks, SPAN_POLICY, decide=decide)
    if SPAN and args.inband:
        summarise_span(legit, attacks, SPAN_POLICY, inband=True, decide=decide)
    print("TEST PASSED" if passed else "TEST FAILED")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
