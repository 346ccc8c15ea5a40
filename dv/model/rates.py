"""False-alarm and detection rates of the checks in the bit-exact model."""

import argparse
import multiprocessing
import pickle
import sys
import time

import numpy as np

from . import channel, core
from . import fields as fd
from .vectors import default_desc

KEY = bytes(range(0x40, 0x50))
PATH_LAG = (96.0, 112.0)
SNR_RANGE = (-15.0, 5.0)
ATTACK_RANGE = (-10.0, 20.0)
MOVE_LAGS = 3
FALSE_ALARM_LIMIT = 0.01
DETECTION_TARGET = 0.99


OVERRIDES = {}


def frame_desc(rng, ppm):
    drift, _ = channel.ppm_fields(ppm)
    return rate_desc(DRIFT=drift, SEED=int(rng.integers(0, 1 << 62)))


def rate_desc(**fields):
    """The measured configuration: spacing 8, one segment of 1,024 pulses, W = 512."""
    desc = default_desc(SPACING=1, WINDOW=512, SEG_LEN0=1024, FP_SHIFT=4, PLACE_LAG=112)
    desc.update(OVERRIDES)
    desc.update(fields)
    return desc


def analyse(desc, frame):
    """First path and the checker's raw values at it."""
    taps = channel.mf_taps()
    tpl0, tpl1 = channel.fit_templates()
    inc, phase = channel.nco_fields(frame)
    desc = dict(desc, NCO_INC=inc, NCO_PHASE0=phase)
    rec, _, _, info = core.run_frame(desc, KEY, taps, tpl0, tpl1, frame.x_i, frame.x_q)
    out = {"record": rec, "base": info["base"]}
    if rec["STATUS"] != fd.ST_OK:
        return out
    i = info["fp"]["L"] - info["base"]
    if 0 <= i < 64:
        used = info["used"]
        lag = info["fp"]["L"]
        pos = info["pos"][used]
        pol = info["pol"][used]
        v_i = pol * info["y_i"][pos + lag]
        v_q = pol * info["y_q"][pos + lag]
        out["pe"] = ((v_i * v_i + v_q * v_q) >> 8).astype(np.int32)
    out["acc"] = {k: info["acc"][k] for k in ("T_I", "T_Q", "E")}
    out["c_i"] = info["acc"]["C_I"][:, i] if 0 <= i < 64 else None
    out["c_q"] = info["acc"]["C_Q"][:, i] if 0 <= i < 64 else None
    out["L"] = info["fp"]["L"]
    return out


def one_frame(args):
    index, seed, kind, overrides = args
    OVERRIDES.update(overrides)
    rng = np.random.default_rng([seed, index])
    ppm = rng.uniform(-40, 40)
    snr = rng.uniform(*SNR_RANGE)
    lag = rng.uniform(*PATH_LAG)
    desc = frame_desc(rng, ppm)
    profile = channel.multipath_profile(rng)
    noise_seed = int(rng.integers(0, 1 << 62))
    attack_db = rng.uniform(*ATTACK_RANGE)
    common = dict(snr_db=snr, ppm=ppm, path_lag=lag, profile=profile)
    frame = channel.Frame(desc, KEY, np.random.default_rng(noise_seed), **common)
    result = {"snr": snr, "kind": kind, "clean": analyse(desc, frame)}
    if kind != "legit":
        attacked = channel.Frame(desc, KEY, np.random.default_rng(noise_seed), attack=kind,
                                 attack_db=attack_db, **common)
        result["attack_db"] = attack_db
        result["attacked"] = analyse(desc, attacked)
    return result


def verdict(data, desc):
    """Status, reason bits and pass flag under the thresholds in desc."""
    rec = data["record"]
    if rec["STATUS"] != fd.ST_OK:
        return rec["STATUS"], 1 << fd.RSN_NO_PATH, False
    acc = dict(data["acc"])
    i = data["L"] - data["base"]
    if "pe" not in data:
        return fd.ST_OK, 1 << fd.RSN_OUTSIDE, False
    c_i = np.zeros((64, 64), dtype=np.int64)
    c_q = np.zeros((64, 64), dtype=np.int64)
    c_i[:, i] = data["c_i"]
    c_q[:, i] = data["c_q"]
    cnt = np.zeros(64, dtype=np.int64)
    cnt[i] = int(np.count_nonzero(data["pe"] > desc["OVR_THR"]))
    acc.update({"C_I": c_i, "C_Q": c_q, "CNT": cnt})
    met = core.checker_metrics(acc, desc, data["L"], data["base"], rec["N"])
    return fd.ST_OK, met["REASON"], met["REASON"] == 0


def summarise(results, desc, label):
    detection = {}
    legit = [r for r in results if r["kind"] == "legit"]
    alarms = [r for r in legit if not verdict(r["clean"], desc)[2]]
    print("%s: legitimate frames %d, false alarms %d (%.2f%%)" % (
        label, len(legit), len(alarms), 100.0 * len(alarms) / max(1, len(legit))))
    reasons = {}
    for r in alarms:
        reasons[verdict(r["clean"], desc)[1]] = reasons.get(verdict(r["clean"], desc)[1], 0) + 1
    if reasons:
        print("  false-alarm reasons: %s" % ", ".join("%02x x%d" % kv for kv in sorted(reasons.items())))
    for kind in ("cicada", "edlc"):
        attacks = [r for r in results if r["kind"] == kind]
        if not attacks:
            continue
        moved = [r for r in attacks
                 if r["attacked"]["record"]["STATUS"] == fd.ST_OK
                 and r["clean"]["record"]["STATUS"] == fd.ST_OK
                 and r["attacked"]["L"] <= r["clean"]["L"] - MOVE_LAGS]
        caught = [r for r in moved if not verdict(r["attacked"], desc)[2]]
        rejected = [r for r in attacks if not verdict(r["attacked"], desc)[2]]
        missed = [r for r in moved if verdict(r["attacked"], desc)[2]]
        print("%s: %s frames %d, first path moved in %d, detected %d of those (%.2f%%), "
              "rejected overall %d" % (label, kind, len(attacks), len(moved), len(caught),
                                        100.0 * len(caught) / max(1, len(moved)), len(rejected)))
        detection[kind] = (len(caught), len(moved))
        for r in missed[:10]:
            print("  missed: SNR %.1f dB, attacker %+.1f dB, lag %d moved to %d" % (
                r["snr"], r["attack_db"], r["clean"]["L"], r["attacked"]["L"]))
    return (len(alarms), len(legit)), detection


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--frames", type=int, default=2000, help="frames of each kind")
    parser.add_argument("--seed", type=int, default=11)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--save", help="pickle the per-frame results here")
    parser.add_argument("--set", action="append", default=[], metavar="FIELD=VALUE",
                        help="override a descriptor field")
    args = parser.parse_args(argv)
    for item in args.set:
        name, value = item.split("=")
        OVERRIDES[name] = int(value, 0)
    work = []
    for offset, kind in enumerate(("legit", "cicada", "edlc")):
        work += [(k, 1000 * args.seed + offset, kind, OVERRIDES) for k in range(args.frames)]
    start = time.time()
    results = []
    with multiprocessing.Pool(args.jobs) as pool:
        for count, result in enumerate(pool.imap_unordered(one_frame, work, chunksize=8), 1):
            results.append(result)
            if count % 500 == 0:
                print("%d of %d frames (%.0f s)" % (count, len(work), time.time() - start),
                      flush=True)
    if args.save:
        with open(args.save, "wb") as out:
            pickle.dump(results, out)
    print("measured %d frames of each kind in %.0f s" % (args.frames, time.time() - start))
    (alarms, legit), detection = summarise(results, rate_desc(), "thresholds")
    passed = alarms <= FALSE_ALARM_LIMIT * legit
    if not passed:
        print("false-alarm target missed")
    for kind, (caught, moved) in sorted(detection.items()):
        if moved == 0:
            print("%s: no frame had its first path moved, so detection was not measured" % kind)
            passed = False
        elif caught < DETECTION_TARGET * moved:
            print("%s: detection target missed" % kind)
            passed = False
    print("TEST PASSED" if passed else "TEST FAILED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
