#!/usr/bin/env python3
"""Checker reference model and vector writer.

Written from the interface specification (sections Pulse positions, CIR
pulses and checked pulses, Checker, CIR snapshot and metrics block).
"""

import math
import random

MF_MAX = 2047
LAGS = 64
BLOCKS = 64

# Pulse event fields
EV_PULSE = 0
EV_POS = 14
EV_NEG = 34
EV_SEG = 35
EV_BLOCK = 37
EV_CIR = 43
EV_CIR_FIRST = 44
EV_CHECKED = 45
EV_CHK_FIRST = 46
EV_BLOCK_LAST = 47
EV_SEG1_LAST = 48
EV_LAST = 49
EV_SEG_FIRST = 50


def positions(cfg):
    """Pulse positions from the Q.30 accumulator, with segment of each pulse."""
    spacing = cfg["spacing"]
    rate = (1 << 30) + cfg["drift"]
    acc = cfg["sts_offset"] << 30
    result = []
    for seg, length in enumerate(cfg["seg_len"]):
        for k in range(length):
            if result:
                acc += spacing * rate
                if k == 0:
                    acc += 2 * cfg["gaps"][seg - 1] * rate
            result.append(((acc + (1 << 29)) >> 30, seg, k))
    return result


def block_of(k, n):
    q, r = n >> 6, n % 64
    if k < r * (q + 1):
        return k // (q + 1)
    return r + (k - r * (q + 1)) // q


def build_events(cfg, pulses, signs):
    events = []
    checked_list = [p for p, (_, seg, _) in enumerate(pulses) if cfg["place"] == 0 or seg >= 1]
    n = len(checked_list)
    order = {p: k for k, p in enumerate(checked_list)}
    nseg = len(cfg["seg_len"])
    for p, (pos, seg, k) in enumerate(pulses):
        word = p << EV_PULSE | pos << EV_POS | (signs[p] < 0) << EV_NEG | seg << EV_SEG
        cir = cfg["place"] == 0 or seg >= 1
        word |= cir << EV_CIR
        word |= (p == 0 or (cfg["place"] == 1 and seg == 1 and k == 0)) << EV_CIR_FIRST
        if p in order:
            kk = order[p]
            blk = block_of(kk, n)
            last_in_block = kk == n - 1 or block_of(kk + 1, n) != blk
            word |= 1 << EV_CHECKED | blk << EV_BLOCK
            word |= (kk == 0) << EV_CHK_FIRST | last_in_block << EV_BLOCK_LAST
        word |= (seg == 0 and k == cfg["seg_len"][0] - 1 and nseg > 1) << EV_SEG1_LAST
        word |= (p == len(pulses) - 1) << EV_LAST
        word |= (k == 0) << EV_SEG_FIRST
        events.append(word)
    return events, checked_list


def make_samples(cfg, pulses, signs, rng, count):
    """Noise plus a few coherent paths, clamped to the MF range."""
    y_i = [0] * count
    y_q = [0] * count
    sigma = cfg["noise"]
    for n in range(count):
        y_i[n] = int(round(rng.gauss(0, sigma)))
        y_q[n] = int(round(rng.gauss(0, sigma)))
    for lag, amp, phase in cfg["paths"]:
        ci = amp * math.cos(phase)
        cq = amp * math.sin(phase)
        for p, (pos, _, _) in enumerate(pulses):
            n = pos + lag
            if 0 <= n < count:
                flip = signs[p]
                if cfg.get("attack") and rng.random() < 0.5:
                    flip = -flip
                y_i[n] += int(round(flip * ci))
                y_q[n] += int(round(flip * cq))
    clamp = lambda v: max(-MF_MAX, min(MF_MAX, v))
    return [clamp(v) for v in y_i], [clamp(v) for v in y_q]


def reference(cfg, pulses, signs, checked_list, y_i, y_q, base):
    """Per-lag sums, block sums and metrics at the first path."""
    n = len(checked_list)
    t_i = [0] * LAGS
    t_q = [0] * LAGS
    energy = [0] * LAGS
    count = [0] * LAGS
    c_i = [[0] * LAGS for _ in range(BLOCKS)]
    c_q = [[0] * LAGS for _ in range(BLOCKS)]
    for k, p in enumerate(checked_list):
        pos = pulses[p][0]
        s = signs[p]
        blk = block_of(k, n)
        for j in range(LAGS):
            vi = s * y_i[pos + base + j]
            vq = s * y_q[pos + base + j]
            t_i[j] += vi
            t_q[j] += vq
            pe = (vi * vi + vq * vq + 128) >> 8
            energy[j] += pe
            count[j] += pe > cfg["ovr_thr"]
            c_i[blk][j] += vi
            c_q[blk][j] += vq
    return dict(t_i=t_i, t_q=t_q, e=energy, cnt=count, c_i=c_i, c_q=c_q, n=n)


def metrics(cfg, acc, base, first, no_path):
    out = dict(base=base, n=acc["n"], reason=0, e_fp=0, early=0, agree=0, disp=0, cnt=0,
               t_i=0, t_q=0, early_exact=0, lhs=0, signal=0, excess=0)
    if no_path:
        return out
    i = first - base
    if i < cfg["early_span"] or i > 63:
        out["reason"] = 1 << 5
        return out
    ti, tq, e, cnt = acc["t_i"][i], acc["t_q"][i], acc["e"][i], acc["cnt"][i]
    n = acc["n"]
    e_noise = cfg["e_noise"]
    signal = max(e - e_noise, 0)
    coh = signal > cfg["e_floor"] and ti * ti + tq * tq >= cfg["coh_thr"] * n * signal
    bt = max(abs(ti), abs(tq)).bit_length()
    tsh = max(0, bt - 15)
    ts_i, ts_q = ti >> tsh, tq >> tsh
    agree = 0
    powers = []
    for b in range(BLOCKS):
        cs_i = acc["c_i"][b][i] >> 4
        cs_q = acc["c_q"][b][i] >> 4
        z_r = cs_i * ts_i + cs_q * ts_q
        z_i = cs_q * ts_i - cs_i * ts_q
        if z_r > 0 and abs(z_i) <= z_r >> cfg["pha_tol"]:
            agree += 1
        powers.append(cs_i * cs_i + cs_q * cs_q)
    mean = sum(powers) >> 6
    disp = sum(1 for pb in powers
               if 16 * pb > mean * cfg["disp_hi"] or 16 * pb < mean * cfg["disp_lo"])
    early = sum(acc["e"][i - k] for k in range(1, cfg["early_span"] + 1))
    excess = max(early - cfg["early_span"] * e_noise, 0)
    early_ok = 16 * excess <= cfg["early_thr"] * signal
    reason = (not coh) | (agree < cfg["pha_min"]) << 1 | (disp > cfg["disp_max"]) << 2
    reason |= (not early_ok) << 3 | (cnt > cfg["ovr_max"]) << 4
    out.update(reason=reason, e_fp=e, early=min(early, 0xFFFFFFFF), agree=agree, disp=disp,
               cnt=cnt, t_i=ti, t_q=tq, early_exact=early, lhs=ti * ti + tq * tq,
               signal=signal, excess=excess)
    return out


def metrics_block(acc):
    beats = []
    for j in range(LAGS):
        beats.append((acc["t_q"][j] & 0xFFFFFFFF) << 32 | (acc["t_i"][j] & 0xFFFFFFFF))
        beats.append((acc["cnt"][j] & 0xFFFF) << 32 | (acc["e"][j] & 0xFFFFFFFF))
    return beats
