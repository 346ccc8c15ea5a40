#!/usr/bin/env python3
"""Write checker test vectors, with expected results from the reference model."""

import math
import random
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT))

from dv.model import core  # noqa: E402
from dv.model import fields as fd  # noqa: E402
from dv.model import verify as vf  # noqa: E402

LAGS = 64
SPAN_SLOTS = 16
SPAN_FIELDS = ("SPAN_EN", "CHK_SPAN", "ALIAS_DEPTH", "PRE_SPAN", "PRE_SCALE", "UEX_REL",
               "UEX_GAIN", "UEX_THR", "COH_MIN", "SLF_FRAC", "NARROW_MIN", "NARROW_FRAC",
               "EXPL_0", "EXPL_1", "EXPL_2", "EXPL_3", "EXPL_4", "EXPL_PRE")
MASK26 = (1 << 26) - 1
U32 = (1 << 32) - 1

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

SPACING_CODE = {8: 0, 16: 1, 32: 2}


def descriptor(cfg):
    words = [0] * 32
    nseg = len(cfg["seg_len"])
    words[0] = SPACING_CODE[cfg["spacing"]] | (nseg - 1) << 2 | cfg["place"] << 7
    words[1] = cfg["window"] | cfg["sts_offset"] << 16
    lens = cfg["seg_len"] + [0] * (4 - nseg)
    words[2] = lens[0] | lens[1] << 16
    words[3] = lens[2] | lens[3] << 16
    gaps = cfg["gaps"] + [0] * (3 - len(cfg["gaps"]))
    words[4] = gaps[0] | gaps[1] << 16
    words[5] = gaps[2] | 0x5A5A << 16
    words[6] = cfg["drift"] & 0xFFFFFFFF
    words[17] = cfg["place_lag"] | cfg["pre_offset"] << 16 | cfg["early_span"] << 24
    words[18] = cfg["ovr_thr"] | cfg["ovr_max"] << 16
    words[19] = cfg["coh_thr"] | cfg["pha_tol"] << 8 | cfg["pha_min"] << 16
    words[20] = cfg["e_floor"]
    words[21] = cfg["disp_hi"] | cfg["disp_lo"] << 8 | cfg["disp_max"] << 16
    words[21] |= cfg["early_thr"] << 24
    words[26] = cfg["e_noise"]

    # Span fields, packed by the model's own field table
    span = cfg.get("span")
    if span:
        packed = fd.pack_desc(dict({name: 0 for name in fd.unpack_desc([0] * 32)}, **span))
        for word in (14, 27, 28, 29, 30, 31):
            words[word] |= packed[word]
    return words


def base_config(rng, spacing, seg_len, window):
    pre = rng.randint(4, 20)
    return dict(
        spacing=spacing, seg_len=seg_len, gaps=[rng.randint(0, 300) for _ in seg_len[1:]],
        window=window, sts_offset=rng.randint(16, 200), drift=rng.randint(-42950, 42950),
        place=0, place_lag=0, pre_offset=pre, early_span=rng.randint(0, pre),
        ovr_thr=rng.randint(200, 3000), ovr_max=0, coh_thr=0, pha_tol=rng.randint(0, 3),
        pha_min=0, e_floor=0, disp_hi=rng.randint(24, 64), disp_lo=rng.randint(0, 12),
        disp_max=0, early_thr=0, e_noise=0, noise_mode=None,
        noise=rng.choice([40, 150, 400]), paths=[], attack=False,
        delay=1, fp_no_path=0, fp_lag=None, place_found=1, place_p=None,
        abort_at=None, hold_events=0, expect_overrun=0, zero_blocks={})


E_NOISE_MAX = 0xFFFFFFFF


def pulse_list(cfg):
    """Position, segment and index in its segment of every pulse, from the model."""
    desc = fd.unpack_desc(descriptor(cfg))
    pos, _, segment = core.pulse_positions(desc)
    result = []
    for p in range(len(pos)):
        k = 0 if p == 0 or segment[p] != segment[p - 1] else result[-1][2] + 1
        result.append((int(pos[p]), int(segment[p]), k))
    return result


def build_events(cfg, pulses, signs):
    """Scheduler events of the job, with the checked pulses' block fields."""
    events = []
    checked_list = [p for p, (_, seg, _) in enumerate(pulses) if cfg["place"] == 0 or seg >= 1]
    n = len(checked_list)
    blocks = core.block_index(n)
    order = {p: k for k, p in enumerate(checked_list)}
    nseg = len(cfg["seg_len"])
    for p, (pos, seg, k) in enumerate(pulses):
        word = p << EV_PULSE | pos << EV_POS | (signs[p] < 0) << EV_NEG | seg << EV_SEG
        cir = cfg["place"] == 0 or seg >= 1
        word |= cir << EV_CIR
        word |= (p == 0 or (cfg["place"] == 1 and seg == 1 and k == 0)) << EV_CIR_FIRST
        if p in order:
            kk = order[p]
            blk = int(blocks[kk])
            last_in_block = kk == n - 1 or blocks[kk + 1] != blk
            word |= 1 << EV_CHECKED | blk << EV_BLOCK
            word |= (kk == 0) << EV_CHK_FIRST | int(last_in_block) << EV_BLOCK_LAST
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
    clamp = lambda v: max(-core.MF_MAX, min(core.MF_MAX, v))
    return [clamp(v) for v in y_i], [clamp(v) for v in y_q]


def checker_base(desc, place_found, place_lag):
    """Base B of the checked lags, from the specification's Checker section."""
    if desc["PLACE"] == 0:
        return desc["PLACE_LAG"] - desc["PRE_OFFSET"]
    lag = place_lag if place_found else desc["PLACE_LAG"]
    return min(max(lag - desc["PRE_OFFSET"], 0), desc["WINDOW"] - LAGS)


def model_sums(cfg, signs, y_i, y_q):
    """Per-lag and block sums of the model over the checked pulses."""
    desc = fd.unpack_desc(descriptor(cfg))
    pos, _, segment = core.pulse_positions(desc)
    used = segment >= 1 if desc["PLACE"] else np.ones(len(pos), dtype=bool)
    pol = np.array(signs, dtype=np.int64)
    base = checker_base(desc, cfg["place_found"], cfg["place_p"] or 0)
    acc = core.checker_accumulate(np.array(y_i, dtype=np.int64), np.array(y_q, dtype=np.int64),
                                  pos[used], pol[used], base, desc["OVR_THR"])
    return dict(acc=acc, base=base, n=int(np.count_nonzero(used)))


def model_result(cfg, sums, first, no_path):
    """Record fields at the checker's ports, from the model's checker and record packing."""
    desc = fd.unpack_desc(descriptor(cfg))
    acc = sums["acc"]
    count = sums["n"]

    # Form the record as the model does, then read the checker's fields back from its beats
    span_beats = []
    if no_path:
        met = None
        rec = {"STATUS": fd.ST_NO_PATH, "REASON": 1 << fd.RSN_NO_PATH}
    else:
        met = core.checker_metrics(acc, desc, first, sums["base"], count)
        span_beats = []
        if desc.get("SPAN_EN") and not met["REASON"] >> fd.RSN_OUTSIDE & 1:
            index = first - sums["base"]
            if cfg["delay"] == 0:
                met, span_beats = vf.span_tests(desc, acc, met, index, count)
            elif index + desc["CHK_SPAN"] > LAGS - 1:
                # Only the OUTSIDE rule needs no alias engine
                met = {key: 0 for key in met}
                met["REASON"] = 1 << fd.RSN_OUTSIDE
            else:
                raise SystemExit("an inline span job needs the alias engine's terms")
        rec = {"STATUS": fd.ST_OK, "N": count}
        rec.update(met)
    beats = fd.pack_record(rec)
    out = dict(
        base=sums["base"],
        n=count,
        reason=(beats[0] >> 32) & 0x3F,
        e_fp=beats[5] & U32,
        early=beats[5] >> 32,
        agree=(beats[6] >> 16) & 0x7F,
        disp=(beats[6] >> 24) & 0x7F,
        cnt=(beats[6] >> 32) & 0xFFFF,
        t_i=beats[7] & MASK26,
        t_q=(beats[7] >> 32) & MASK26,
        span_reason=(beats[0] >> (32 + fd.RSN_SPAN)) & 7,
        span_beats=[] if no_path else span_beats)

    # Keep the exact values that place the thresholds at their boundaries
    met = met or {"E_F": 0, "EARLY": 0, "T_I": 0, "T_Q": 0}
    e_noise = desc["E_NOISE"]
    out["early_exact"] = met["EARLY"]
    out["lhs"] = met["T_I"] ** 2 + met["T_Q"] ** 2
    out["signal"] = max(met["E_F"] - e_noise, 0)
    out["excess"] = max(met["EARLY"] - desc["EARLY_SPAN"] * e_noise, 0)
    return out


def metrics_beats(acc):
    """The 128 beats of the metrics block."""
    beats = []
    for j in range(LAGS):
        beats.append(core.word32(int(acc["T_I"][j])) | core.word32(int(acc["T_Q"][j])) << 32)
        beats.append(int(acc["E"][j]) | int(acc["CNT"][j]) << 32)
    return beats


def choose_noise(cfg, rng, result, sums, first):
    """Set E_NOISE at the clamp boundaries that the test names."""
    mode = cfg["noise_mode"]
    i = first - result["base"]
    if mode is None or result["reason"] & (1 << fd.RSN_OUTSIDE) or cfg["fp_no_path"]:
        return
    e = int(sums["acc"]["E"][i])
    early = result["early_exact"]
    span = cfg["early_span"]
    # Smallest noise that leaves no early excess
    edge = -(-early // span) if span else 0
    if mode == "signal_zero":
        cfg["e_noise"] = min(E_NOISE_MAX, e + rng.randint(1, 5000))
    elif mode == "signal_equal":
        cfg["e_noise"] = e
    elif mode == "signal_one":
        cfg["e_noise"] = max(0, e - 1)
    elif mode == "excess_edge":
        cfg["e_noise"] = min(E_NOISE_MAX, edge)
    elif mode == "excess_one":
        cfg["e_noise"] = max(0, edge - 1)
    elif mode == "max":
        cfg["e_noise"] = E_NOISE_MAX
    elif mode == "ratio":
        # Excess near ten times the signal, so EARLY_THR lands near 160
        cfg["e_noise"] = max(0, min(E_NOISE_MAX, (early - 10 * e) // (span - 10)))
    elif mode == "fraction":
        cfg["e_noise"] = e * rng.randint(1, 15) // 16
    else:
        raise SystemExit("unknown noise mode " + mode)


def choose_thresholds(cfg, rng, result, sums):
    """Put each pass/fail threshold at or next to its boundary."""
    if result["reason"] & (1 << fd.RSN_OUTSIDE) or cfg["fp_no_path"]:
        return
    n = sums["n"]
    lhs = result["lhs"]
    signal = result["signal"]
    coh = lhs // (n * signal) if signal else rng.randint(0, 255)
    cfg["coh_thr"] = max(0, min(255, coh + rng.choice([0, 0, 1])))
    floor_step = {"equal": 0, "below": 1, "high_half": -0xFFFF, "low_half": 0xFFFF}
    step = floor_step[cfg["floor_mode"]] if "floor_mode" in cfg else rng.choice([1, 1, 0])
    cfg["e_floor"] = max(0, min(0xFFFFFFFF, signal - step))
    cfg["pha_min"] = max(0, min(64, result["agree"] + rng.choice([0, 1])))
    cfg["disp_max"] = max(0, min(127, result["disp"] - rng.choice([0, 1])))
    cfg["ovr_max"] = max(0, result["cnt"] - rng.choice([0, 1]))
    if signal:
        thr = -(-16 * result["excess"] // signal)
        step = cfg["early_step"] if "early_step" in cfg else rng.choice([0, 0, 1])
        cfg["early_thr"] = max(0, min(255, thr - step))
    else:
        cfg["early_thr"] = rng.randint(0, 255)


def zero_block_sums(cfg, pulses, signs, checked, y_i, y_q, first):
    """Set the first-path samples of the named blocks so each C_b >>> 4 is zero."""
    blocks = core.block_index(len(checked))
    for blk, mode in cfg["zero_blocks"].items():
        members = [p for k, p in zip(blocks, checked) if k == blk]
        index = [pulses[p][0] + first for p in members]
        if mode == "zero":
            for m in index:
                y_i[m] = y_q[m] = 0
            continue

        # Pair the pulses so each second product cancels the first, and zero a leftover
        for a, b in zip(members[0::2], members[1::2]):
            ma, mb = pulses[a][0] + first, pulses[b][0] + first
            y_i[mb] = -signs[a] * signs[b] * y_i[ma]
            y_q[mb] = -signs[a] * signs[b] * y_q[ma]
        if len(members) % 2:
            y_i[index[-1]] = y_q[index[-1]] = 0

        # Leave a residue under 16 on the last pulse, which the shift by 4 drops
        if mode == "residue":
            last = index[-1]
            y_i[last] += signs[members[-1]] * 13
            y_q[last] += signs[members[-1]] * 6
            if max(abs(y_i[last]), abs(y_q[last])) > core.MF_MAX:
                raise SystemExit("block %d residue leaves the sample range" % blk)


def check_zero_blocks(cfg, sums, first):
    """Stop when a named block does not reach the checker with a zero sum."""
    i = first - sums["base"]
    for blk, mode in cfg["zero_blocks"].items():
        c_i, c_q = int(sums["acc"]["C_I"][blk][i]), int(sums["acc"]["C_Q"][blk][i])
        wanted = (13, 6) if mode == "residue" else (0, 0)
        if (c_i, c_q) != wanted or c_i >> 4 or c_q >> 4:
            raise SystemExit("block %d has sum (%d, %d), not %s" % (blk, c_i, c_q, wanted))


def build_job(cfg, rng):
    pulses = pulse_list(cfg)
    signs = [rng.choice([1, -1]) for _ in pulses]
    events, checked = build_events(cfg, pulses, signs)
    window = cfg["window"]
    count = pulses[-1][0] + window
    count += count % 2
    y_i, y_q = make_samples(cfg, pulses, signs, rng, count)

    # Shape the samples at the first path, then sum them in the model
    first = cfg["place_lag"] if cfg["delay"] == 0 or cfg["fp_lag"] is None else cfg["fp_lag"]
    zero_block_sums(cfg, pulses, signs, checked, y_i, y_q, first)
    sums = model_sums(cfg, signs, y_i, y_q)
    base = sums["base"]
    check_zero_blocks(cfg, sums, first)

    # Set noise and thresholds from the model's metrics, then take its final result.
    # A job that is ended before its done has no result to compare.
    no_path = cfg["fp_no_path"]
    if cfg.get("no_result"):
        result = dict(base=base, n=sums["n"], reason=0, e_fp=0, early=0, agree=0, disp=0,
                      cnt=0, t_i=0, t_q=0, span_reason=0, span_beats=[], early_exact=0,
                      lhs=0, signal=0, excess=0)
    else:
        result = model_result(cfg, sums, first, no_path)
        choose_noise(cfg, rng, result, sums, first)
        result = model_result(cfg, sums, first, no_path)
        choose_thresholds(cfg, rng, result, sums)
        result = model_result(cfg, sums, first, no_path)

    # Timing of fp strobes, in cycles after the frame's first pair
    seg1_last = pulses[cfg["seg_len"][0] - 1][0]
    first_checked = pulses[checked[0]][0]
    last_checked = pulses[checked[-1]][0]
    place_cycle = min((seg1_last + window) // 2 + rng.randint(0, 100),
                      (first_checked + base) // 2 + 560)
    if cfg.get("late_place"):
        # Placement after the first checked pulse's samples reach the checker
        place_cycle = (first_checked + base + 16) // 2 + 641 + 40
    done_cycle = count // 2 + rng.randint(0, 1300)
    if cfg.get("abort_in_eval"):
        # End the job while the metrics are being evaluated
        cfg["abort_at"] = max(done_cycle, (last_checked + base + 64) // 2 + 650) + 60
    if cfg.get("abort_in_tasks"):
        # End the job while lag groups issue, once the delay line has passed the first pulse
        start = 641 + (first_checked + base + 64) // 2
        cfg["abort_at"] = (1 << 31) | (start + rng.randint(0, 200))
    if cfg.get("end_at") == "done":
        # End the job in the first cycle in which the checker's done is due
        cfg["abort_at"] = 1 << 30
    elif cfg.get("end_at") == "alias":
        # End the job in the first cycle in which the alias engine offers a result
        cfg["abort_at"] = 1 << 29
    elif cfg.get("end_at") == "overrun":
        # End the job in the first cycle in which the overrun is due
        cfg["abort_at"] = 1 << 28
    elif cfg.get("end_at") == "overrun_task":
        # End the job in the cycle of the task that overruns the window
        cfg["abort_at"] = 1 << 27
    if cfg["expect_overrun"]:
        # Hold events until the first checked pulse's samples have left the window
        delay = 641 if cfg["delay"] else 0
        cfg["hold_events"] = delay + (first_checked + base + 64) // 2 + 200
    return dict(cfg=cfg, events=events, y_i=y_i, y_q=y_q, result=result, sums=sums,
                beats=metrics_beats(sums["acc"]), place_cycle=place_cycle,
                done_cycle=done_cycle, last_sample=last_checked + base + 63,
                first_lag=first)


def write_jobs(path, jobs):
    with open(path, "w") as f:
        f.write("%x\n" % len(jobs))
        for job in jobs:
            cfg = job["cfg"]
            res = job["result"]
            fp_lag = job["first_lag"] if cfg["delay"] else 0
            place_p = cfg["place_p"] or 0
            # Bit 1 of the second word streams span beats, 2 D + 1 beats (bits 11:8)
            # for each of the lags in bits 23:16
            span = cfg.get("span") or {}
            stream = 0
            if cfg.get("stream_span"):
                lags = span["PRE_SPAN"] + span["CHK_SPAN"] + 1
                stream = 2 | (2 * span["ALIAS_DEPTH"] + 1) << 8 | lags << 16
            head = [
                0xFFFFFFFF if cfg["abort_at"] is None else cfg["abort_at"],
                cfg["expect_overrun"] | stream, cfg["hold_events"], 20 + len(job["events"]) % 37,
                job["place_cycle"], cfg["place_found"], place_p, job["done_cycle"],
                cfg["fp_no_path"], fp_lag, job["last_sample"], int(cfg.get("by_reset", False))
            ]
            f.write(" ".join("%x" % v for v in head) + "\n")
            f.write(" ".join("%x" % w for w in descriptor(cfg)) + "\n")
            pairs = len(job["y_i"]) // 2
            f.write("%x %x\n" % (pairs, len(job["events"])))
            m12 = 0xFFF
            for k in range(pairs):
                n = 2 * k
                f.write("%x %x %x %x\n" % (job["y_i"][n] & m12, job["y_q"][n] & m12,
                                           job["y_i"][n + 1] & m12, job["y_q"][n + 1] & m12))
            for ev in job["events"]:
                f.write("%x\n" % ev)
            m26 = (1 << 26) - 1
            exp = [res["base"], res["n"], res["reason"], res["e_fp"], res["early"], res["agree"],
                   res["disp"], res["cnt"], res["t_i"] & m26, res["t_q"] & m26,
                   res["span_reason"], len(res["span_beats"])]
            f.write(" ".join("%x" % v for v in exp) + "\n")
            span = res["span_beats"] + [0] * (SPAN_SLOTS - len(res["span_beats"]))
            for beat in job["beats"] + span:
                f.write("%x\n" % beat)


def signal_paths(rng, lag, strong=True):
    amp = rng.uniform(300, 900) if strong else rng.uniform(20, 80)
    phase = rng.uniform(0, 2 * math.pi)
    paths = [(lag, amp, phase)]
    for extra in range(rng.randint(0, 3)):
        paths.append((lag + rng.randint(1, 30), amp * rng.uniform(0.2, 1.2),
                      rng.uniform(0, 2 * math.pi)))
    return paths


def place_register(cfg, rng, offset=None):
    window = cfg["window"]
    if offset is None:
        offset = rng.randint(cfg["pre_offset"], 63)
    cfg["place_lag"] = rng.randint(cfg["pre_offset"], window - 64 + cfg["pre_offset"])
    base = cfg["place_lag"] - cfg["pre_offset"]
    cfg["fp_lag"] = base + offset
    cfg["paths"] = signal_paths(rng, cfg["fp_lag"])


def span_fields(rng, cfg, verify, chk_span=None):
    """Span test fields that pass the model's validation for the build."""
    def expl():
        return rng.randrange(1 << 11) | rng.randint(0, fd.EXPL_SHIFT_MAX) << 11

    def coh():
        return rng.randrange(1, 1 << 7) | rng.randint(0, 20) << 7

    span = {name: 0 for name in SPAN_FIELDS}
    span.update(SPAN_EN=1, CHK_SPAN=rng.randint(0, fd.CHK_SPAN_MAX) if chk_span is None else chk_span,
                PRE_SPAN=rng.randint(0, min(fd.PRE_SPAN_MAX, cfg["pre_offset"])),
                PRE_SCALE=rng.randint(1, 15), UEX_REL=rng.randrange(256),
                UEX_GAIN=rng.randrange(256), UEX_THR=expl() | 1,
                COH_MIN=coh() if verify or rng.random() < 0.5 else 0)
    for k in range(fd.CHK_SPAN_MAX + 1):
        span["EXPL_%d" % k] = expl()
    span["EXPL_PRE"] = expl()
    cfg["span"] = span


def check_span_off(cfg):
    """Stop unless the descriptor keeps the span fields and ALIAS_DEPTH above 8 with
    SPAN_EN clear, and would be refused with SPAN_EN set, so that the checker has
    fields to ignore."""
    desc = fd.unpack_desc(descriptor(cfg))
    kept = {name: desc[name] for name in SPAN_FIELDS}
    if kept != cfg["span"] or desc["ALIAS_DEPTH"] <= fd.ALIAS_DEPTH_MAX:
        raise SystemExit("the descriptor does not keep the span fields")
    if fd.validate_span(dict(desc, SPAN_EN=1)):
        raise SystemExit("the span fields would pass validation with SPAN_EN set")


def check_span_ignored(job):
    """Stop unless the model gives the job the same result with every span field
    cleared."""
    cfg = dict(job["cfg"], span={name: 0 for name in SPAN_FIELDS})
    bare = model_result(cfg, job["sums"], job["first_lag"], cfg["fp_no_path"])
    if bare != job["result"]:
        raise SystemExit("the span fields change the model result with SPAN_EN clear")


def scenario(name, seed):
    rng = random.Random(seed)
    jobs = []
    delay = 1
    if name == "seg64_sp4":
        for attack in (False, True):
            cfg = base_config(rng, 8, [64], 512)
            place_register(cfg, rng)
            cfg["attack"] = attack
            jobs.append(cfg)
    elif name == "sp8_4096":
        cfg = base_config(rng, 16, [4096], 1024)
        cfg["pre_offset"] = 16
        cfg["early_span"] = 12
        cfg["place_lag"] = 1024 - 64 + 16
        cfg["fp_lag"] = cfg["place_lag"] + 5
        cfg["paths"] = signal_paths(rng, cfg["fp_lag"])
        jobs.append(cfg)
    elif name == "sp4_4096":
        cfg = base_config(rng, 8, [4096], 512)
        cfg["drift"] = -42950
        cfg["pre_offset"] = 20
        cfg["early_span"] = 20
        cfg["place_lag"] = 512 - 64 + 20
        cfg["fp_lag"] = cfg["place_lag"] + 3
        cfg["paths"] = signal_paths(rng, cfg["fp_lag"])
        jobs.append(cfg)
    elif name == "n_odd":
        for lens in ([100, 77], [64, 65, 66]):
            cfg = base_config(rng, 8, lens, 512)
            cfg["drift"] = rng.choice([-42950, 42950])
            place_register(cfg, rng)
            jobs.append(cfg)
    elif name == "outside":
        for offset in (64, 70, -3, -1, "below", "at", 63):
            cfg = base_config(rng, 16, [80], 256)
            cfg["early_span"] = rng.randint(1, cfg["pre_offset"])
            if offset == "below":
                offset = cfg["early_span"] - 1
            elif offset == "at":
                offset = cfg["early_span"]
            place_register(cfg, rng, max(0, offset))
            if offset < 0:
                # Keep F at or above lag 0
                cfg["place_lag"] = max(cfg["place_lag"], cfg["pre_offset"] - offset)
            cfg["fp_lag"] = cfg["place_lag"] - cfg["pre_offset"] + offset
            jobs.append(cfg)
    elif name == "efloor":
        for mode in ("equal", "below", "high_half", "low_half"):
            cfg = base_config(rng, 16, [96], 512)
            place_register(cfg, rng)
            cfg["paths"] = signal_paths(rng, cfg["fp_lag"], strong=False)
            cfg["floor_mode"] = mode
            jobs.append(cfg)
    elif name == "place1":
        cases = ((1, "mid"), (1, "low"), (1, "high"), (0, "mid"), (1, "late"), (0, "low"),
                 (0, "high"))
        for found, where in cases:
            cfg = base_config(rng, 8, [64, rng.randint(64, 150), 70], 512)
            cfg["place"] = 1
            cfg["place_found"] = found
            if where == "low":
                cfg["place_p"] = rng.randint(0, cfg["pre_offset"] - 1)
            elif where == "high":
                cfg["place_p"] = rng.randint(512 - 64 + cfg["pre_offset"] + 1, 511)
            else:
                cfg["place_p"] = rng.randint(100, 400)
            cfg["late_place"] = where == "late"
            if not found:
                # The strobe still carries a lag, which must be ignored for PLACE_LAG
                cfg["place_lag"] = cfg["place_p"]
                cfg["place_p"] = rng.randint(0, 511)
            p = cfg["place_p"] if found else cfg["place_lag"]
            base = max(0, min(512 - 64, p - cfg["pre_offset"]))
            cfg["fp_lag"] = base + rng.randint(cfg["early_span"], 63)
            cfg["paths"] = signal_paths(rng, cfg["fp_lag"])
            jobs.append(cfg)
    elif name == "seq_end":
        cfg = base_config(rng, 8, [200], 512)
        place_register(cfg, rng)
        cfg["abort_at"] = rng.randint(300, 700)
        jobs.append(cfg)
        cfg = base_config(rng, 8, [120], 512)
        place_register(cfg, rng)
        jobs.append(cfg)
        cfg = base_config(rng, 16, [100], 256)
        place_register(cfg, rng)
        cfg["abort_in_eval"] = True
        jobs.append(cfg)
        cfg = base_config(rng, 16, [70], 256)
        place_register(cfg, rng)
        jobs.append(cfg)
        cfg = base_config(rng, 8, [300], 512)
        place_register(cfg, rng)
        cfg["abort_in_tasks"] = True
        jobs.append(cfg)
        cfg = base_config(rng, 8, [90], 512)
        place_register(cfg, rng)
        jobs.append(cfg)
    elif name == "end_at_done":
        # A job end in the cycle in which the checker finishes, with SPAN_EN clear and
        # with the span past lag 63 at ALIAS_DEPTH 0, each followed by a whole job
        for span in (None, "outside"):
            cfg = base_config(rng, 16, [96], 256)
            if span is None:
                place_register(cfg, rng)
            else:
                place_register(cfg, rng, 62)
                span_fields(rng, cfg, False, 3)
            cfg["end_at"] = "done"
            jobs.append(cfg)
            cfg = base_config(rng, 16, [96], 256)
            place_register(cfg, rng)
            jobs.append(cfg)
    elif name == "end_at_overrun":
        # A job end in the cycle of the overrun and in the cycle before it, each followed
        # by a whole job
        for end in ("overrun", "overrun_task"):
            cfg = base_config(rng, 8, [100], 512)
            place_register(cfg, rng)
            cfg["hold_events"] = 900
            cfg["expect_overrun"] = 1
            cfg["end_at"] = end
            jobs.append(cfg)
            cfg = base_config(rng, 8, [64], 512)
            place_register(cfg, rng)
            jobs.append(cfg)
    elif name == "verify_end_at_done":
        # The same in the verify build, where the span check runs at the candidate
        delay = 0
        for span in (False, True):
            for end in (True, False):
                cfg = base_config(rng, 16, [96], 256)
                place_register(cfg, rng)
                cfg["fp_lag"] = None
                cfg["paths"] = signal_paths(rng, cfg["place_lag"])
                if span:
                    span_fields(rng, cfg, True, 0)
                if end:
                    cfg["end_at"] = "done"
                jobs.append(cfg)
    elif name == "end_at_alias":
        # A job end in the cycle in which the alias engine offers a result, at depths
        # 2 and 0, each followed by a whole job
        for depth in (2, 0):
            cfg = base_config(rng, 16, [64], 256)
            cfg["pre_offset"] = max(cfg["pre_offset"], 4)
            cfg["early_span"] = min(cfg["early_span"], cfg["pre_offset"])
            place_register(cfg, rng, rng.randint(cfg["pre_offset"], 60))
            span_fields(rng, cfg, False)
            if depth:
                # Span words 30 and 31 of a job that met the flush cycle at D = 2
                cfg["span"].update({key: value for key, value in fd.unpack_desc(
                    [0] * 30 + [0x76949327, 0x02450349]).items()
                    if key in SPAN_FIELDS and key not in ("NARROW_MIN", "NARROW_FRAC")})
            cfg["span"]["ALIAS_DEPTH"] = depth
            cfg["stream_span"] = True
            cfg["no_result"] = True
            cfg["end_at"] = "alias"
            jobs.append(cfg)
            cfg = base_config(rng, 16, [64], 256)
            place_register(cfg, rng)
            jobs.append(cfg)
    elif name == "span_off_depth":
        # SPAN_EN clear with ALIAS_DEPTH 9 to 15 and the other span fields anywhere in
        # their widths, which the record and metrics must ignore
        for depth in (9, 15, rng.randint(10, 14)):
            cfg = base_config(rng, rng.choice([8, 16]), [rng.randint(64, 200)], 512)
            place_register(cfg, rng)
            span = {name: 0 for name in SPAN_FIELDS}
            span.update(CHK_SPAN=rng.randint(0, 7), PRE_SPAN=rng.randint(0, 15),
                        PRE_SCALE=rng.randint(0, 15), UEX_REL=rng.randrange(256),
                        UEX_GAIN=rng.randrange(256), UEX_THR=rng.randrange(1 << 16),
                        COH_MIN=rng.randrange(1 << 12), SLF_FRAC=rng.randrange(16),
                        NARROW_MIN=rng.randrange(1 << 12), NARROW_FRAC=rng.randrange(16))
            for field in ("EXPL_0", "EXPL_1", "EXPL_2", "EXPL_3", "EXPL_4", "EXPL_PRE"):
                span[field] = rng.randrange(1 << 16)
            span.update(SPAN_EN=0, ALIAS_DEPTH=depth)
            cfg["span"] = span
            check_span_off(cfg)
            jobs.append(cfg)
    elif name == "reset":
        for mode in ("samples", None, "eval", None):
            cfg = base_config(rng, 8, [rng.randint(64, 150)], 512)
            place_register(cfg, rng)
            if mode == "samples":
                cfg["abort_at"] = rng.randint(100, 300)
                cfg["by_reset"] = True
            elif mode == "eval":
                cfg["abort_in_eval"] = True
                cfg["by_reset"] = True
            jobs.append(cfg)
    elif name == "no_path":
        cfg = base_config(rng, 16, [64], 256)
        place_register(cfg, rng)
        cfg["fp_no_path"] = 1
        jobs.append(cfg)
    elif name == "overrun":
        cfg = base_config(rng, 8, [100], 512)
        place_register(cfg, rng)
        cfg["hold_events"] = 900
        cfg["expect_overrun"] = 1
        jobs.append(cfg)
        cfg = base_config(rng, 8, [64], 512)
        place_register(cfg, rng)
        jobs.append(cfg)
    elif name == "verify":
        delay = 0
        for spacing, lens, window in ((8, [64], 512), (16, [300, 90], 1024), (32, [70], 256)):
            cfg = base_config(rng, spacing, lens, window)
            place_register(cfg, rng)
            cfg["fp_lag"] = None
            cfg["paths"] = signal_paths(rng, cfg["place_lag"])
            jobs.append(cfg)
    elif name == "span_verify":
        # Span tests at the host's candidate, and the OUTSIDE rule past lag 63
        delay = 0
        for spacing, lens, window, pre in ((8, [64], 512, None), (16, [300, 90], 1024, None),
                                           (32, [70], 256, None), (16, [120], 512, 62),
                                           (8, [200], 512, 59), (16, [64], 256, 63)):
            cfg = base_config(rng, spacing, lens, window)
            if pre is not None:
                cfg["pre_offset"] = pre
                cfg["early_span"] = rng.randint(0, 20)
            place_register(cfg, rng)
            cfg["fp_lag"] = None
            cfg["paths"] = signal_paths(rng, cfg["place_lag"])
            span_fields(rng, cfg, True, 4 if pre is not None and pre + 4 > 63 else None)
            jobs.append(cfg)
    elif name == "span_outside":
        # Inline jobs whose span passes lag 63, one with no path and one outside at F
        for offset, chk_span in ((63, 1), (60, 4), (62, 2), (61, 3)):
            cfg = base_config(rng, 16, [rng.randint(64, 120)], 512)
            place_register(cfg, rng, offset)
            span_fields(rng, cfg, False, chk_span)
            jobs.append(cfg)
        cfg = base_config(rng, 16, [64], 256)
        place_register(cfg, rng)
        cfg["fp_no_path"] = 1
        span_fields(rng, cfg, False, 0)
        jobs.append(cfg)
        cfg = base_config(rng, 16, [80], 256)
        cfg["early_span"] = rng.randint(1, cfg["pre_offset"])
        place_register(cfg, rng, cfg["early_span"] - 1)
        span_fields(rng, cfg, False, 0)
        jobs.append(cfg)
    elif name == "noise":
        modes = (("signal_zero", None), ("signal_zero", "early"), ("signal_equal", None),
                 ("signal_one", None), ("excess_edge", None), ("excess_one", 0),
                 ("excess_one", 1), ("fraction", "early"))
        for mode, option in modes:
            cfg = base_config(rng, rng.choice([8, 16]), [rng.randint(64, 160)], 512)
            cfg["early_span"] = rng.randint(1, cfg["pre_offset"])
            place_register(cfg, rng, rng.randint(cfg["early_span"], 63))
            cfg["noise_mode"] = mode
            if option == "early":
                # A strong path inside the early span, as an early-commit attack leaves it
                lag = cfg["fp_lag"] - rng.randint(1, cfg["early_span"])
                cfg["paths"].append((lag, rng.uniform(600, 900), rng.uniform(0, 2 * math.pi)))
            elif option is not None:
                cfg["early_step"] = option
            jobs.append(cfg)
        # Zero span with the noise correction on
        cfg = base_config(rng, 16, [80], 256)
        cfg["early_span"] = 0
        place_register(cfg, rng)
        cfg["noise_mode"] = "fraction"
        jobs.append(cfg)
    elif name == "noise_max":
        # Clipped samples on every lag, so E, EARLY and the noise product are near their widths
        for mode in ("max", "excess_edge", "excess_one", "signal_one", "ratio", None):
            cfg = base_config(rng, 16, [4096], 1024)
            # One step under the exact bound, which the saturated EARLY would pass
            cfg["early_step"] = 1
            cfg["pre_offset"] = 63
            cfg["early_span"] = 63
            cfg["noise"] = 6000
            place_register(cfg, rng, 63)
            cfg["noise_mode"] = mode
            jobs.append(cfg)
    elif name == "zero_block":
        # Blocks at F whose sum shifts to zero, so z_r = 0 and the block must not agree
        cases = ((64, {5: "zero"}), (128, {0: "cancel", 63: "residue"}),
                 (200, {2: "cancel", 40: "zero", 41: "residue"}),
                 (96, {b: "zero" for b in range(64)}))
        for count, blocks in cases:
            cfg = base_config(rng, 16, [count], 512)
            cfg["noise"] = 40
            place_register(cfg, rng)

            # Keep one path, so no other pulse adds a product at F
            cfg["paths"] = cfg["paths"][:1]
            cfg["zero_blocks"] = blocks
            jobs.append(cfg)
    elif name.startswith("random"):
        noise_rng = random.Random(seed + 7919)
        for _ in range(4):
            spacing = rng.choice([8, 16, 32])
            window = rng.choice([w for w in (256, 512, 1024) if w <= 128 * spacing // 2])
            lens = [rng.randint(64, 200) for _ in range(rng.randint(1, 3))]
            cfg = base_config(rng, spacing, lens, window)
            place_register(cfg, rng)
            cfg["attack"] = rng.random() < 0.3
            # Draw the noise mode apart, so the rest of the stimulus keeps its seed
            cfg["noise_mode"] = noise_rng.choice([None, None, "fraction", "excess_one"])
            jobs.append(cfg)
    else:
        raise SystemExit("unknown test " + name)
    for cfg in jobs:
        cfg["delay"] = delay
    built = [build_job(cfg, rng) for cfg in jobs]
    if name == "span_off_depth":
        for job in built:
            check_span_ignored(job)
    return built


def main():
    name, seed, path = sys.argv[1], int(sys.argv[2]), sys.argv[3]
    jobs = scenario(name, seed)
    write_jobs(path, jobs)
    print("wrote %d jobs of %s, seed %d, expected values from dv/model" % (len(jobs), name, seed))
    for k, job in enumerate(jobs):
        res = job["result"]
        if job["cfg"].get("no_result"):
            print("job %d: N=%d base=%d, ended before its done, so no result is expected" %
                  (k, res["n"], res["base"]))
            continue
        print("job %d: model expects N=%d base=%d reason=%02x agree=%d disp=%d cnt=%d E=%d "
              "E_NOISE=%d signal=%d early=%d excess=%d span reason=%d span beats=%d" %
              (k, res["n"], res["base"], res["reason"], res["agree"], res["disp"], res["cnt"],
               res["e_fp"], job["cfg"]["e_noise"], res["signal"], res["early_exact"],
               res["excess"], res["span_reason"], len(res["span_beats"])))
        if res["early"] != res["early_exact"]:
            cfg = job["cfg"]
            excess = max(res["early"] - cfg["early_span"] * cfg["e_noise"], 0)
            saturated_ok = 16 * excess <= cfg["early_thr"] * res["signal"]
            exact_ok = not res["reason"] & (1 << 3)
            print("job %d: EARLY saturates, the saturated record would %s the early test" %
                  (k, "agree with" if saturated_ok == exact_ok else "reverse"))


if __name__ == "__main__":
    main()
