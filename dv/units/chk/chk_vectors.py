#!/usr/bin/env python3
"""Write checker test vectors and expected results for one named test."""

import math
import random
import sys

import chk_model as model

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
    return words


def base_config(rng, spacing, seg_len, window):
    pre = rng.randint(4, 20)
    return dict(
        spacing=spacing, seg_len=seg_len, gaps=[rng.randint(0, 300) for _ in seg_len[1:]],
        window=window, sts_offset=rng.randint(16, 200), drift=rng.randint(-42950, 42950),
        place=0, place_lag=0, pre_offset=pre, early_span=rng.randint(0, pre),
        ovr_thr=rng.randint(200, 3000), ovr_max=0, coh_thr=0, pha_tol=rng.randint(0, 3),
        pha_min=0, e_floor=0, disp_hi=rng.randint(24, 64), disp_lo=rng.randint(0, 12),
        disp_max=0, early_thr=0, noise=rng.choice([40, 150, 400]), paths=[], attack=False,
        delay=1, fp_no_path=0, fp_lag=None, place_found=1, place_p=None,
        abort_at=None, hold_events=0, expect_overrun=0)


def choose_thresholds(cfg, rng, result, acc, first):
    """Put each pass/fail threshold at or next to its boundary."""
    i = first - result["base"]
    if result["reason"] & (1 << 5) or cfg["fp_no_path"]:
        return
    e = acc["e"][i]
    n = acc["n"]
    lhs = result["lhs"]
    coh = lhs // (n * e) if e else 0
    cfg["coh_thr"] = max(0, min(255, coh + rng.choice([0, 0, 1])))
    floor_step = {"equal": 0, "below": 1, "high_half": -0xFFFF, "low_half": 0xFFFF}
    step = floor_step[cfg["floor_mode"]] if "floor_mode" in cfg else rng.choice([1, 1, 0])
    cfg["e_floor"] = max(0, min(0xFFFFFFFF, e - step))
    cfg["pha_min"] = max(0, min(64, result["agree"] + rng.choice([0, 1])))
    cfg["disp_max"] = max(0, min(127, result["disp"] - rng.choice([0, 1])))
    cfg["ovr_max"] = max(0, result["cnt"] - rng.choice([0, 1]))
    if e:
        thr = -(-16 * result["early_exact"] // e)
        cfg["early_thr"] = max(0, min(255, thr - rng.choice([0, 0, 1])))


def build_job(cfg, rng):
    pulses = model.positions(cfg)
    signs = [rng.choice([1, -1]) for _ in pulses]
    events, checked = model.build_events(cfg, pulses, signs)
    window = cfg["window"]
    count = pulses[-1][0] + window
    count += count % 2
    y_i, y_q = model.make_samples(cfg, pulses, signs, rng, count)

    # Place the checked lags
    if cfg["place"] == 0:
        base = cfg["place_lag"] - cfg["pre_offset"]
    elif not cfg["place_found"]:
        base = 0
    else:
        base = max(0, min(window - 64, cfg["place_p"] - cfg["pre_offset"]))
    first = cfg["place_lag"] if cfg["delay"] == 0 or cfg["fp_lag"] is None else cfg["fp_lag"]
    acc = model.reference(cfg, pulses, signs, checked, y_i, y_q, base)
    result = model.metrics(cfg, acc, base, first, cfg["fp_no_path"])
    choose_thresholds(cfg, rng, result, acc, first)
    result = model.metrics(cfg, acc, base, first, cfg["fp_no_path"])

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
    if cfg["expect_overrun"]:
        # Hold events until the first checked pulse's samples have left the window
        delay = 641 if cfg["delay"] else 0
        cfg["hold_events"] = delay + (first_checked + base + 64) // 2 + 200
    return dict(cfg=cfg, events=events, y_i=y_i, y_q=y_q, result=result,
                beats=model.metrics_block(acc), place_cycle=place_cycle,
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
            head = [
                0xFFFFFFFF if cfg["abort_at"] is None else cfg["abort_at"],
                cfg["expect_overrun"], cfg["hold_events"], 20 + len(job["events"]) % 37,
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
                   res["disp"], res["cnt"], res["t_i"] & m26, res["t_q"] & m26]
            f.write(" ".join("%x" % v for v in exp) + "\n")
            for beat in job["beats"]:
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
        for offset in (64, 70, -3, "below", "at", 63):
            cfg = base_config(rng, 16, [80], 256)
            cfg["early_span"] = rng.randint(1, cfg["pre_offset"])
            if offset == "below":
                offset = cfg["early_span"] - 1
            elif offset == "at":
                offset = cfg["early_span"]
            place_register(cfg, rng, max(0, offset))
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
        for found, where in ((1, "mid"), (1, "low"), (1, "high"), (0, "mid"), (1, "late")):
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
            p = cfg["place_p"] if found else 0
            base = 0 if not found else max(0, min(512 - 64, p - cfg["pre_offset"]))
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
    elif name.startswith("random"):
        for _ in range(4):
            spacing = rng.choice([8, 16, 32])
            window = rng.choice([w for w in (256, 512, 1024) if w <= 128 * spacing // 2])
            lens = [rng.randint(64, 200) for _ in range(rng.randint(1, 3))]
            cfg = base_config(rng, spacing, lens, window)
            place_register(cfg, rng)
            cfg["attack"] = rng.random() < 0.3
            jobs.append(cfg)
    else:
        raise SystemExit("unknown test " + name)
    for cfg in jobs:
        cfg["delay"] = delay
    return [build_job(cfg, rng) for cfg in jobs]


def main():
    name, seed, path = sys.argv[1], int(sys.argv[2]), sys.argv[3]
    jobs = scenario(name, seed)
    write_jobs(path, jobs)
    for k, job in enumerate(jobs):
        res = job["result"]
        print("job %d: N=%d base=%d reason=%02x agree=%d disp=%d cnt=%d" %
              (k, res["n"], res["base"], res["reason"], res["agree"], res["disp"], res["cnt"]))


if __name__ == "__main__":
    main()
