"""False-alarm and detection rates of the checks"""

import argparse
import itertools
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
FALSE_ALARM_LIMIT = 0.01
DETECTION_TARGET = 0.99
KINDS = ("legit", "cicada", "edlc")
ATTACK_NAMES = {"cicada": "Cicada", "edlc": "early-detect/late-commit"}

# An attack counts when it moves the first path 1 m (3.3 samples) earlier, within 0.3 m
MOVE_RANGE = (2.3, 4.3)
MOVE_LEAST = 1.0

# Noise that the modem reports, per ADC component in LSB
NOISE_SIGMA = 12.0

# Host policy chosen on seed 11 (OVR_THR is OVR_FACTOR times the noise pulse energy)
POLICY = {"COH_THR": 2, "OVR_FACTOR": 10, "OVR_MAX": 32}

# Threshold of the proposed coherence test, in COH_THR units
PROPOSED_COH_THR = 7

SNR_BINS = (-15, -10, -5, 0, 5)
ATTACK_BINS = (-10, 0, 10, 20)


def noise_energy(desc, taps, sigma=NOISE_SIGMA):
    """Mean checker pulse energy pe of noise alone at the MF output."""
    gain = sum(int(t) * int(t) for t in taps)
    variance = sigma * sigma * gain / float(1 << (2 * desc["MF_SHIFT"]))
    return 2.0 * variance / 256.0


def rate_desc(**fields):
    """The measured configuration: spacing 8, one segment of 1,024 pulses, W = 512."""
    desc = default_desc(SPACING=1, WINDOW=512, SEG_LEN0=1024, FP_SHIFT=4, PLACE_LAG=112)
    desc.update(fields)
    return desc


def host_fields(desc, taps, policy):
    """Checker fields that host software writes from the modem's noise estimate."""
    noise = noise_energy(desc, taps)
    return {"COH_THR": policy["COH_THR"],
            "OVR_THR": int(round(policy["OVR_FACTOR"] * noise)),
            "OVR_MAX": policy["OVR_MAX"]}


def frame_desc(rng, ppm, taps=None):
    drift, _ = channel.ppm_fields(ppm)
    desc = rate_desc(DRIFT=drift, SEED=int(rng.integers(0, 1 << 62)))
    desc.update(host_fields(desc, taps or channel.mf_taps(), POLICY))
    return desc


def analyse(desc, frame):
    """Record of the bit-exact model and the checker's raw values at the first path."""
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
        out["c_i"] = info["acc"]["C_I"][:, i]
        out["c_q"] = info["acc"]["C_Q"][:, i]
    out["acc"] = {k: info["acc"][k] for k in ("T_I", "T_Q", "E")}
    out["L"] = info["fp"]["L"]
    return out


def one_frame(args):
    index, seed, kind = args
    taps = channel.mf_taps()
    rng = np.random.default_rng([seed, index])
    ppm = rng.uniform(-40, 40)
    snr = rng.uniform(*SNR_RANGE)
    lag = rng.uniform(*PATH_LAG)
    desc = frame_desc(rng, ppm, taps)
    profile = channel.multipath_profile(rng)
    noise_seed = int(rng.integers(0, 1 << 62))
    attack_db = rng.uniform(*ATTACK_RANGE)
    common = dict(snr_db=snr, ppm=ppm, path_lag=lag, profile=profile)
    frame = channel.Frame(desc, KEY, np.random.default_rng(noise_seed), **common)
    result = {"index": index, "snr": snr, "kind": kind, "path_lag": lag, "desc": desc,
              "clean": analyse(desc, frame)}
    if kind != "legit":
        attacked = channel.Frame(desc, KEY, np.random.default_rng(noise_seed), attack=kind,
                                 attack_db=attack_db,
                                 attack_rng=np.random.default_rng([seed, index, 1]), **common)
        result["attack_db"] = attack_db
        result["attacked"] = analyse(desc, attacked)
    return result


def verdict(data, desc):
    """Reason bits of the specified checker at the first path under the fields of desc."""
    rec = data["record"]
    if rec["STATUS"] != fd.ST_OK:
        return 1 << fd.RSN_NO_PATH
    if "pe" not in data:
        return 1 << fd.RSN_OUTSIDE
    i = data["L"] - data["base"]
    acc = dict(data["acc"])
    c_i = np.zeros((64, 64), dtype=np.int64)
    c_q = np.zeros((64, 64), dtype=np.int64)
    c_i[:, i] = data["c_i"]
    c_q[:, i] = data["c_q"]
    cnt = np.zeros(64, dtype=np.int64)
    cnt[i] = int(np.count_nonzero(data["pe"] > desc["OVR_THR"]))
    acc.update({"C_I": c_i, "C_Q": c_q, "CNT": cnt})
    return core.checker_metrics(acc, desc, data["L"], data["base"], rec["N"])["REASON"]


def proposed_coherence(t_i, t_q, e_f, count, e_noise, threshold):
    """Proposal, not in the specification and not used by the bit-exact model.

    Coherence over the first-path energy less the noise energy expected at the
    lag: T_i^2 + T_q^2 >= threshold * N * (E[F] - E_NOISE), with E_NOISE a new
    descriptor field that the host sets to N times the per-pulse noise energy.
    A frame whose E[F] does not exceed E_NOISE passes.
    """
    excess = e_f - e_noise
    if excess <= 0:
        return True
    return t_i * t_i + t_q * t_q >= threshold * count * excess


def proposed_reason(data, desc, noise, threshold=PROPOSED_COH_THR):
    """Reason bits with the coherence test replaced by the proposal."""
    reason = verdict(data, desc)
    if reason & ((1 << fd.RSN_NO_PATH) | (1 << fd.RSN_OUTSIDE)):
        return reason
    i = data["L"] - data["base"]
    t_i = int(data["acc"]["T_I"][i])
    t_q = int(data["acc"]["T_Q"][i])
    e_f = int(data["acc"]["E"][i])
    count = data["record"]["N"]
    reason &= ~(1 << fd.RSN_COHERENCE)
    if not proposed_coherence(t_i, t_q, e_f, count, int(round(count * noise)), threshold):
        reason |= 1 << fd.RSN_COHERENCE
    return reason


def shift_samples(result):
    """How far the attacker moved the first path, in samples, or None."""
    clean = result["clean"]["record"]
    attacked = result["attacked"]["record"]
    if clean["STATUS"] != fd.ST_OK or attacked["STATUS"] != fd.ST_OK:
        return None
    return (clean["FP_Q6"] - attacked["FP_Q6"]) / 64.0


def classify(result):
    """moved (about 1 m earlier), less, further or unmoved."""
    shift = shift_samples(result)
    if shift is None or shift < MOVE_LEAST:
        return "unmoved"
    if shift < MOVE_RANGE[0]:
        return "less"
    if shift <= MOVE_RANGE[1]:
        return "moved"
    return "further"


def bin_index(value, edges):
    """Bin of value, with the top edge in the last bin."""
    return min(max(int(np.searchsorted(edges, value, side="right")) - 1, 0), len(edges) - 2)


def bin_names(edges):
    return ["%+d..%+d" % pair for pair in zip(edges[:-1], edges[1:])]


def print_grid(title, rows):
    """Missed over counted frames by SNR (rows) and attacker power (columns)."""
    print("  %s, missed/counted by SNR (dB) and attacker power (dB):" % title)
    print("    %-10s" % "SNR" + "".join("%12s" % c for c in bin_names(ATTACK_BINS)))
    for row, label in enumerate(bin_names(SNR_BINS)):
        cells = []
        for column in range(len(ATTACK_BINS) - 1):
            chosen = [r for r in rows if bin_index(r["snr"], SNR_BINS) == row
                      and bin_index(r["attack_db"], ATTACK_BINS) == column]
            missed = sum(1 for r in chosen if r["pass"])
            cells.append("%d/%d" % (missed, len(chosen)))
        print("    %-10s" % label + "".join("%12s" % c for c in cells))


def target_line(name, count, total, target, at_most):
    if total == 0:
        print("%s: not measured (no counted frame), target %s %.2f%%: MISS" % (
            name, "at most" if at_most else "at least", 100 * target))
        return False
    rate = count / total
    met = rate <= target if at_most else rate >= target
    print("%s: %.2f%% (%d of %d), target %s %.2f%%: %s" % (
        name, 100 * rate, count, total, "at most" if at_most else "at least", 100 * target,
        "PASS" if met else "MISS"))
    return met


def summarise(results):
    """Print the rates and return True when every target is met."""
    taps = channel.mf_taps()
    passed = True

    # Check that the model's verdicts match the re-evaluated ones
    mismatches = 0
    for r in results:
        for name in ("clean", "attacked"):
            if name in r:
                rec = r[name]["record"]
                model = rec.get("REASON", 1 << fd.RSN_NO_PATH)
                if model != verdict(r[name], r["desc"]):
                    mismatches += 1
    if mismatches:
        print("re-evaluated verdicts differ from the model in %d frames" % mismatches)
        passed = False
    else:
        print("re-evaluated verdicts match the model in every frame")

    # False alarms
    legit = [r for r in results if r["kind"] == "legit"]
    for r in legit:
        r["pass"] = bool(r["clean"]["record"].get("PASS", 0))
    alarms = [r for r in legit if not r["pass"]]
    reasons = {}
    for r in alarms:
        reason = r["clean"]["record"]["REASON"]
        reasons[reason] = reasons.get(reason, 0) + 1
    print("legitimate frames %d, false alarms %d, reasons %s" % (
        len(legit), len(alarms), ", ".join("%02x x%d" % kv for kv in sorted(reasons.items()))
        or "none"))
    for row, label in enumerate(bin_names(SNR_BINS)):
        chosen = [r for r in legit if bin_index(r["snr"], SNR_BINS) == row]
        rejected = sum(1 for r in chosen if not r["pass"])
        print("  SNR %s dB: %d of %d" % (label, rejected, len(chosen)))
    lines = [("false alarms", len(alarms), len(legit), FALSE_ALARM_LIMIT, True)]

    # Where a legitimate first path lands after the path delay
    offsets = [r["clean"]["record"]["FP_Q6"] / 64.0 - r["path_lag"] for r in legit
               if r["clean"]["record"]["STATUS"] == fd.ST_OK]
    earliest = float(np.percentile(offsets, 1)) if offsets else 0.0
    print("  legitimate first path at least %.2f samples after the path delay in 99%% of frames"
          % earliest)

    # Detection
    for kind in KINDS[1:]:
        attacks = [r for r in results if r["kind"] == kind]
        if not attacks:
            continue
        groups = {"moved": [], "less": [], "further": [], "unmoved": []}
        for r in attacks:
            r["pass"] = bool(r["attacked"]["record"].get("PASS", 0))
            groups[classify(r)].append(r)
        moved = groups["moved"]
        shifts = [shift_samples(r) for r in moved]
        print("%s frames %d: first path moved %.1f to %.1f samples earlier in %d" % (
            ATTACK_NAMES[kind], len(attacks), MOVE_RANGE[0], MOVE_RANGE[1], len(moved)))
        if shifts:
            print("  counted frames moved %.2f to %.2f samples, mean %.2f" % (
                min(shifts), max(shifts), float(np.mean(shifts))))
            late = [r["index"] for r in moved
                    if r["attacked"]["record"]["FP_Q6"] / 64.0 - r["path_lag"] >= earliest]
            print("  counted frames whose first path is not ahead of a legitimate one: %d %s" % (
                len(late), late))
        labels = {"less": "moved %.1f to %.1f samples" % (MOVE_LEAST, MOVE_RANGE[0]),
                  "further": "moved over %.1f samples" % MOVE_RANGE[1],
                  "unmoved": "moved under %.1f samples or no path" % MOVE_LEAST}
        for name in ("less", "further", "unmoved"):
            group = groups[name]
            print("  not counted, %s: %d frames, %d rejected" % (
                labels[name], len(group), sum(1 for r in group if not r["pass"])))
        print_grid(ATTACK_NAMES[kind], moved)
        for r in moved:
            if r["pass"]:
                print("  missed: frame %d, SNR %+.1f dB, attacker %+.1f dB, moved %.2f samples" % (
                    r["index"], r["snr"], r["attack_db"], shift_samples(r)))
        caught = sum(1 for r in moved if not r["pass"])
        lines.append(("%s detection" % ATTACK_NAMES[kind], caught, len(moved), DETECTION_TARGET,
                      False))

    for line in lines:
        passed &= target_line(*line)

    # Proposed coherence test, reported apart from the targets
    noise = noise_energy(rate_desc(), taps)
    print("proposal (not the specified checker): coherence over E[F] less %.1f * N, "
          "threshold %d/256" % (noise, PROPOSED_COH_THR))
    alarms = sum(1 for r in legit if proposed_reason(r["clean"], r["desc"], noise))
    print("  proposal false alarms: %d of %d" % (alarms, len(legit)))
    for kind in KINDS[1:]:
        moved = [r for r in results if r["kind"] == kind and classify(r) == "moved"]
        caught = sum(1 for r in moved if proposed_reason(r["attacked"], r["desc"], noise))
        further = [r for r in results if r["kind"] == kind and classify(r) == "further"]
        print("  proposal %s detection: %d of %d counted, %d of %d moved further" % (
            ATTACK_NAMES[kind], caught, len(moved),
            sum(1 for r in further if proposed_reason(r["attacked"], r["desc"], noise)),
            len(further)))
    return passed


def features(data, noise):
    """Per-frame values that the threshold search sweeps, or None without a checked lag."""
    if data["record"]["STATUS"] != fd.ST_OK or "pe" not in data:
        return None
    i = data["L"] - data["base"]
    t_i = int(data["acc"]["T_I"][i])
    t_q = int(data["acc"]["T_Q"][i])
    e_f = int(data["acc"]["E"][i])
    count = data["record"]["N"]
    desc = dict(rate_desc(), PHA_MIN=0, DISP_MAX=64)
    tested = (1 << fd.RSN_COHERENCE) | (1 << fd.RSN_OVER_ENERGY)
    coherence = (t_i * t_i + t_q * t_q) / float(count * e_f) if count * e_f else 0.0
    return {"coh": coherence, "pe": data["pe"] / noise, "other": verdict(data, desc) & ~tested}


def tune(results):
    """Search COH_THR, OVR_THR and OVR_MAX for the best detection at most 0.5% false alarms."""
    noise = noise_energy(rate_desc(), channel.mf_taps())
    rows = []
    for r in results:
        if r["kind"] == "legit":
            data = features(r["clean"], noise)
        elif classify(r) == "moved":
            data = features(r["attacked"], noise)
        else:
            continue
        rows.append((r["kind"], data))
    best = None
    for coh, factor, limit in itertools.product((1, 2, 3), (2, 3, 4, 6, 8, 10, 12, 16),
                                                (0, 4, 8, 16, 32, 64, 128, 256)):
        rejected = {kind: 0 for kind in KINDS}
        totals = {kind: 0 for kind in KINDS}
        for kind, f in rows:
            totals[kind] += 1
            if (f is None or f["coh"] < coh or np.count_nonzero(f["pe"] > factor) > limit
                    or f["other"]):
                rejected[kind] += 1
        if rejected["legit"] > 0.005 * totals["legit"]:
            continue
        score = min(rejected[k] / max(1, totals[k]) for k in KINDS[1:])
        key = (score, -rejected["legit"])
        if best is None or key > best[0]:
            policy = {"COH_THR": coh, "OVR_FACTOR": factor, "OVR_MAX": limit}
            best = (key, policy, rejected, totals)
    if best is None:
        print("no setting keeps false alarms at or below 0.5%")
        return
    _, policy, rejected, totals = best
    print("best policy %s: false alarms %d of %d, detection %s" % (
        policy, rejected["legit"], totals["legit"],
        ", ".join("%s %d of %d" % (ATTACK_NAMES[k], rejected[k], totals[k]) for k in KINDS[1:])))


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--frames", type=int, default=2000, help="frames of each kind")
    parser.add_argument("--seed", type=int, default=12)
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--save", help="pickle the per-frame results here")
    parser.add_argument("--load", help="summarise pickled results instead of running frames")
    parser.add_argument("--tune", action="store_true", help="search the host policy")
    args = parser.parse_args(argv)

    # Run or load the frames
    start = time.time()
    if args.load:
        with open(args.load, "rb") as source:
            results = pickle.load(source)
        print("loaded %d results from %s" % (len(results), args.load))
    else:
        work = []
        for offset, kind in enumerate(KINDS):
            work += [(k, 1000 * args.seed + offset, kind) for k in range(args.frames)]
        print("running %d frames of each kind, seed %d, %d processes" % (
            args.frames, args.seed, args.jobs), flush=True)
        results = []
        with multiprocessing.Pool(args.jobs) as pool:
            for count, result in enumerate(pool.imap_unordered(one_frame, work, chunksize=8), 1):
                results.append(result)
                if count % 500 == 0:
                    print("%d of %d frames (%.0f s)" % (count, len(work), time.time() - start),
                          flush=True)
        results.sort(key=lambda r: (KINDS.index(r["kind"]), r["index"]))
        if args.save:
            with open(args.save, "wb") as out:
                pickle.dump(results, out)
        print("ran %d frames of each kind in %.0f s" % (args.frames, time.time() - start))

    # Report
    if args.tune:
        tune(results)
    policy = host_fields(rate_desc(), channel.mf_taps(), POLICY)
    print("host policy: %s from noise sigma %.1f LSB" % (
        ", ".join("%s %d" % kv for kv in sorted(policy.items())), NOISE_SIGMA))
    passed = summarise(results)
    print("TEST PASSED" if passed else "TEST FAILED")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
