"""Floating-point twin of the sample path, without quantization after the ADC."""

import math

import numpy as np

from . import core

# The twin rotates with unit gain and the bit-exact table with 255/256, so the
# absolute THR_MIN is scaled to the twin's energies
ROTATOR_GAIN = (255.0 / 256.0) ** 2


def front_end(x_i, x_q, desc, taps):
    x = np.asarray(x_i, dtype=np.float64) + 1j * np.asarray(x_q, dtype=np.float64)
    if desc["DC_EN"]:
        size = 1 << desc["DC_LOG2"]
        d = x - x[:size].mean()
        d[:size] = 0
    else:
        d = x
    n = np.arange(len(x), dtype=np.float64)
    phase = (desc["NCO_PHASE0"] + n * desc["NCO_INC"]) / 2.0 ** 32
    r = d * np.exp(-2j * math.pi * phase)
    y = np.convolve(r, np.asarray(taps, dtype=np.float64))[:len(r)]
    return y / 2.0 ** desc["MF_SHIFT"]


def first_path(cir, desc, tpl0, tpl1):
    window = len(cir)
    energy = np.abs(cir / 2.0 ** desc["FP_SHIFT"]) ** 2

    # Set the threshold
    floor = energy[:1 << desc["NF_LOG2"]].mean()
    peak = int(np.argmax(energy))
    pk_log2 = desc.get("PK_LOG2", 0)
    thr_peak = energy[peak] / 2.0 ** pk_log2 if pk_log2 else 0.0
    thr = max(floor * desc["THR_FACTOR"] / 16.0, desc["THR_MIN"] / ROTATOR_GAIN, thr_peak)
    if energy[peak] <= thr:
        return None

    # Find the edge, anchor and fit
    low = max(0, peak - desc["SB_SPAN"])
    lead = low + int(np.nonzero(energy[low:peak + 1] > thr)[0][0])
    anchor = core.fit_anchor(energy, lead, peak)
    u = np.array([energy[anchor + k] if 0 <= anchor + k < window else 0.0
                  for k in range(-4, 4)]) - thr
    num = float(np.dot(tpl1, u))
    den = float(np.dot(tpl0, u))
    frac = 0.0 if den <= 0 else float(np.clip(64.0 * num / den, -64.0, 64.0))
    return {"L": lead, "ANCHOR": anchor, "FP": 64.0 * anchor + frac, "THR": thr, "PEAK": peak}


def timestamp(desc, taps, tpl0, tpl1, key, x_i, x_q, frame_ts=0):
    """First-path timestamp in 1/64 sample as a real number, or None."""
    pos, resid, segment = core.pulse_positions(desc)
    pol = core.polarities(key, desc["SEED"], len(pos)).astype(np.float64)
    y = front_end(x_i, x_q, desc, taps)
    used = segment > 0 if desc["PLACE"] else np.ones(len(pos), dtype=bool)
    windows = np.lib.stride_tricks.sliding_window_view(y, desc["WINDOW"])
    cir = pol[used] @ windows[pos[used]]
    result = first_path(cir, desc, tpl0, tpl1)
    if result is None:
        return None
    mean_resid = resid[used].mean() / 2.0 ** 30
    ts = (frame_ts + desc["STS_OFFSET"]) * 64.0 + result["FP"] - 64.0 * mean_resid
    result["TS"] = ts
    return result
