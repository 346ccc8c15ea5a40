"""Self-checks of the reference model against independent computations."""

import math
import os
import re
import sys

from fractions import Fraction

import numpy as np

from . import channel, core
from . import fields as fd
from .selfcheck import Checks
from .vectors import default_desc

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
check = Checks(52)


def defs():
    text = open(os.path.join(ROOT, "rtl", "include", "mrm_defs.vh")).read()
    return {m.group(1): int(m.group(2)) for m in
            re.finditer(r"localparam\s+integer\s+(\w+)\s*=\s*(\d+);", text)}


def test_layout():
    values = defs()
    for name, (word, lsb, width, _) in fd.DESC_FIELDS.items():
        key = "MRM_D_%s_LSB" % name
        if key in values:
            check("descriptor %s position" % name, values[key] == 32 * word + lsb)
    record = {"SEQ": 1, "STATUS": 1, "PASS": 1, "REASON": 1, "TAG": 1, "FRAME_TS": 1,
              "STROBES": 1, "TS_Q6": 1, "FP_Q6": 1, "RESID_Q6": 1, "PEAK_LAG": 1, "FLOOR": 1,
              "THR": 1, "E_F": 1, "EARLY": 1, "N": 1, "AGREE": 1, "DISP_CNT": 1, "CNT": 1,
              "SAT_CNT": 1, "T_I": 1, "T_Q": 1}
    names = {"THR": "THRESHOLD", "E_F": "E_FP", "EARLY": "EARLY_SUM", "N": "N_CHECKED",
             "CNT": "OVR_CNT"}
    for field in record:
        beats = fd.pack_record({field: 1})
        bit = next(64 * k + b for k, beat in enumerate(beats) for b in range(64) if beat >> b & 1)
        key = "MRM_R_%s_LSB" % names.get(field, field)
        check("record %s position" % field, values.get(key) == bit, "bit %d" % bit)
    text = open(os.path.join(ROOT, "rtl", "include", "mrm_defs.vh")).read()
    offsets = {m.group(1): int(m.group(2), 16) for m in
               re.finditer(r"localparam\s+\[11:0\]\s+MRM_A_(\w+)\s*=\s*12'h([0-9A-Fa-f]+);", text)}
    for name, value in offsets.items():
        check("register %s offset" % name, getattr(fd, "A_" + name, None) == value)
    desc = default_desc(SEED=(1 << 127) + 12345, EARLIEST=(1 << 47) + 3, DRIFT=-42950,
                        SNAP_ADDR=(1 << 40) + 8, MET_ADDR=16)
    check("descriptor round trip", fd.unpack_desc(fd.pack_desc(desc)) == desc)


def test_keystream():
    key = bytes(range(16))
    seed = 0x00112233445566778899AABBCCDDEEFF
    block = core.keystream_blocks(key, seed, 2)
    check("AES-128 known answer", block[:16].hex() == "69c4e0d86a7b0430d8cdb78070b4c55a")
    pol = core.polarities(key, seed, 16)
    expected = [1 - 2 * ((0x69 >> (7 - k)) & 1) for k in range(8)]
    expected += [1 - 2 * ((0xC4 >> (7 - k)) & 1) for k in range(8)]
    check("polarity bit order", list(pol) == expected)
    wrap = core.polarities(key, (1 << 128) - 1, 256)
    check("counter wraps modulo 2^128", len(wrap) == 256)


def test_cos():
    table = core.COS_TABLE
    check("cos table ends", table[0] == 255 and table[256] == 0 and table[128] == 180)
    angles = np.arange(1024)
    d_i = np.full(1024, 100, dtype=np.int64)
    d_q = np.zeros(1024, dtype=np.int64)
    desc = {"NCO_INC": 1 << 22, "NCO_PHASE0": 0}
    r_i, r_q = core.derotate(d_i, d_q, desc)
    exact = 100 * np.exp(-2j * np.pi * angles / 1024) * 255 / 256
    error = max(np.max(np.abs(r_i - exact.real)), np.max(np.abs(r_q - exact.imag)))
    check("derotation against complex rotation", error <= 1.0, "max error %.2f" % error)


def test_positions():
    desc = default_desc(NSEG=2, SEG_LEN0=100, SEG_LEN1=80, SEG_LEN2=70, GAP0=5, GAP1=300,
                        DRIFT=-42950, STS_OFFSET=700, SPACING=2)
    pos, resid, seg = core.pulse_positions(desc)
    acc = desc["STS_OFFSET"] << 30
    rate = (1 << 30) + desc["DRIFT"]
    ok = True
    for p in range(len(pos)):
        if p > 0:
            acc += 32 * rate
            if p == 100:
                acc += 2 * 5 * rate
            if p == 180:
                acc += 2 * 300 * rate
        t = (acc + (1 << 29)) >> 30
        ok &= pos[p] == t and resid[p] == acc - t * (1 << 30)
    check("positions against a plain loop", ok)
    check("residuals in range", resid.min() >= -(1 << 29) and resid.max() < (1 << 29))
    long = default_desc(SEG_LEN0=4096, SPACING=2, DRIFT=-42950)
    steps = set(np.diff(core.pulse_positions(long)[0]).tolist())
    check("slips at -40 ppm", steps == {31, 32}, str(sorted(steps)))
    turns = 40e-6 * channel.CARRIER / channel.SAMPLE_RATE * 16384 * 32
    check("carrier turns over the longest STS", 160 < turns < 175, "%.1f" % turns)


def test_correlate():
    rng = np.random.default_rng(5)
    y = rng.integers(-2047, 2048, 3000)
    pos = np.sort(rng.choice(2000, 50, replace=False))
    pol = rng.choice([-1, 1], 50)
    fast = core.correlate(y, pos, pol, 256, chunk=7)
    slow = [sum(int(pol[p]) * int(y[pos[p] + l]) for p in range(50)) for l in range(256)]
    check("CIR against a plain loop", list(fast) == slow)


def test_mf():
    rng = np.random.default_rng(6)
    r = rng.integers(-508, 509, 200)
    taps = rng.integers(-128, 128, 16)
    for shift in (0, 5):
        y = core.matched_filter(r, taps, shift)
        ok = True
        for n in range(200):
            acc = sum(int(taps[k]) * int(r[n - k]) for k in range(16) if n - k >= 0)
            if shift:
                acc = (acc + (1 << (shift - 1))) >> shift
            ok &= y[n] == max(-2047, min(2047, acc))
        check("matched filter shift %d against a plain loop" % shift, ok)


def test_blocks():
    for count in (64, 100, 127, 128, 1000):
        blocks = core.block_index(count)
        sizes = np.bincount(blocks, minlength=64)
        q, r = count >> 6, count & 63
        expected = [q + 1] * r + [q] * (64 - r)
        check("block sizes for %d pulses" % count,
              list(sizes) == expected and np.all(np.diff(blocks) >= 0))


def plain_first_path(cir_i, cir_q, desc, tpl0, tpl1):
    """First path with Python integers and plain loops."""
    shift = desc["FP_SHIFT"]
    rnd = (1 << shift) // 2
    energy = []
    for ci, cq in zip(cir_i, cir_q):
        a_i = min(max((int(ci) + rnd) >> shift, -(1 << 17)), (1 << 17) - 1)
        a_q = min(max((int(cq) + rnd) >> shift, -(1 << 17)), (1 << 17) - 1)
        energy.append(a_i * a_i + a_q * a_q)
    window = len(energy)
    floor = sum(energy[:1 << desc["NF_LOG2"]]) >> desc["NF_LOG2"]
    peak = energy.index(max(energy))
    thr = min((floor * desc["THR_FACTOR"]) >> 4, (1 << 36) - 1)
    thr = max(thr, desc["THR_MIN"])
    if desc["PK_LOG2"]:
        thr = max(thr, energy[peak] >> desc["PK_LOG2"])
    out = {"FLOOR": min(floor, 0xFFFFFFFF), "THR": min(thr, 0xFFFFFFFF), "PEAK_LAG": peak}
    if energy[peak] <= thr:
        return dict(out, NO_PATH=True)
    lead = max(0, peak - desc["SB_SPAN"])
    while energy[lead] <= thr:
        lead += 1
    anchor = lead
    while anchor < peak and energy[anchor] < energy[anchor + 1]:
        anchor += 1
    u = []
    for k in range(-4, 4):
        lag = anchor + k
        u.append((energy[lag] if 0 <= lag < window else 0) - thr)
    m = 0
    for k in range(8):
        if tpl0[k] or tpl1[k]:
            m = max(m, abs(u[k]))
    sh = max(0, m.bit_length() - 15)
    v = [x // (1 << sh) for x in u]
    num = sum(tpl1[k] * v[k] for k in range(8) if tpl0[k] or tpl1[k])
    den = sum(tpl0[k] * v[k] for k in range(8) if tpl0[k] or tpl1[k])
    frac = 0
    if den > 0:
        # Round 1024 |NUM| / DEN half up with exact fractions
        q = min(math.floor(Fraction(1024 * abs(num), den) + Fraction(1, 2)), 1024)
        frac = q if num >= 0 else -q
    fine = 1024 * anchor + frac
    return dict(out, NO_PATH=False, L=lead, ANCHOR=anchor, FRAC=frac, FP_Q10=fine,
                FP_Q6=nearest(Fraction(fine, 16)))


def nearest(value):
    """An exact fraction rounded to the nearest integer, halves upwards."""
    return math.floor(value + Fraction(1, 2))


def test_first_path():
    desc = default_desc(FP_SHIFT=0, NF_LOG2=3, THR_FACTOR=0x30, THR_MIN=10, SB_SPAN=5)
    cir_i = np.zeros(256, dtype=np.int64)
    cir_q = np.zeros(256, dtype=np.int64)
    cir_i[:8] = 2
    cir_i[40:44] = [3, 20, 60, 30]
    cir_q[50] = 100
    tpl0, tpl1 = channel.fit_templates()
    res = core.first_path(cir_i, cir_q, desc, tpl0, tpl1)
    check("noise floor and threshold", res["FLOOR"] == 4 and res["THR"] == 12)
    check("peak and search-back", res["PEAK_LAG"] == 50 and not res["NO_PATH"] and res["L"] == 50)
    check("isolated peak fits to its own lag", res["FP_Q6"] == 64 * 50, "FP_Q6 %d" % res["FP_Q6"])

    # Leading edge at 41, local maximum at 42, parabola through 400, 3600 and 900, whose
    # vertex is 512000 / 11800 = 43.39 of 1/1024 lag, so FP_Q10 is 43051 and FP_Q6 2691
    desc["SB_SPAN"] = 20
    res = core.first_path(cir_i, cir_q, desc, tpl0, tpl1)
    check("leading edge, anchor and fit",
          res["L"] == 41 and res.get("ANCHOR") == 42 and res.get("FP_Q10") == 43051
          and res["FP_Q6"] == 2691, "FP_Q10 %s, FP_Q6 %d" % (res.get("FP_Q10"), res["FP_Q6"]))

    # A peak-relative threshold of 10000 / 16 leaves 3600 above and 400 below
    res = core.first_path(cir_i, cir_q, dict(desc, PK_LOG2=4), tpl0, tpl1)
    check("peak-relative threshold moves the leading edge",
          res["THR"] == 625 and res["L"] == 42 and res["ANCHOR"] == 42)
    res = core.first_path(cir_i, cir_q, dict(desc, PK_LOG2=1), tpl0, tpl1)
    check("peak-relative threshold never removes the path",
          res["THR"] == 5000 and not res["NO_PATH"] and res["L"] == 50)

    # Halves round up, also for negative amplitudes
    small = dict(desc, FP_SHIFT=2, THR_FACTOR=0, THR_MIN=0)
    cir_i[:] = 0
    cir_q[:] = 0
    cir_i[60:64] = [6, -6, 5, -7]
    res = core.first_path(cir_i, cir_q, small, tpl0, tpl1)
    check("amplitude rounds half up", list(res["energy"][60:64]) == [4, 1, 1, 4])

    # Floor and threshold above 32 bits saturate in the record
    cir_i[:] = (1 << 17) - 1
    cir_q[:] = -(1 << 17)
    cir_q[100] = (1 << 25) - 1
    res = core.first_path(cir_i, cir_q, dict(desc, FP_SHIFT=1), tpl0, tpl1)
    check("floor and threshold saturate at 2^32 - 1",
          res["FLOOR"] == 0xFFFFFFFF and res["THR"] == 0xFFFFFFFF
          and res["THR_FULL"] == min((res["FLOOR_FULL"] * 0x30) >> 4, (1 << 36) - 1))

    cir_i[:] = 0
    cir_q[:] = 0
    res = core.first_path(cir_i, cir_q, desc, tpl0, tpl1)
    check("all-zero CIR gives no path", res["NO_PATH"] and res["THR"] == 10)

    # Random CIRs against plain loops, with other templates as well
    rng = np.random.default_rng(11)
    templates = [(tpl0, tpl1), ([0, 0, 0, 0, 32, 64, 32, 0], [0, 0, 0, 0, -32, 0, 32, 0]),
                 ([0, 0, 0, -127, 127, 0, 0, 0], [0, 0, 0, 0, -127, 0, 0, 0]),
                 (list(rng.integers(-128, 128, 8)), list(rng.integers(-128, 128, 8)))]
    bad = 0
    for trial in range(300):
        window = 256
        scale = 1 << int(rng.integers(4, 26))
        cir_i = np.clip(rng.normal(0, scale / 40, window), -(1 << 25), (1 << 25) - 1).astype(np.int64)
        cir_q = np.clip(rng.normal(0, scale / 40, window), -(1 << 25), (1 << 25) - 1).astype(np.int64)
        where = int(rng.integers(0, window))
        for offset, gain in ((0, 1.0), (int(rng.integers(1, 12)), rng.uniform(0.2, 2.0))):
            lags = np.arange(window) - where - offset
            cir_i += (gain * scale * np.sinc(lags / 2.0)).astype(np.int64)
        cir_i = np.clip(cir_i, -(1 << 25), (1 << 25) - 1)
        fields = dict(desc, FP_SHIFT=int(rng.integers(0, 11)), NF_LOG2=int(rng.integers(3, 9)),
                      THR_FACTOR=int(rng.integers(0, 256)), THR_MIN=int(rng.integers(0, 1 << 20)),
                      SB_SPAN=int(rng.integers(0, 1024)), PK_LOG2=int(rng.integers(0, 16)))
        t0, t1 = templates[trial % len(templates)]
        model = core.first_path(cir_i, cir_q, fields, t0, t1)
        plain = plain_first_path(cir_i, cir_q, fields, [int(x) for x in t0], [int(x) for x in t1])
        for key, value in plain.items():
            if model.get(key) != value:
                bad += 1
                break
    check("first path against plain loops, 300 random CIRs", bad == 0, "%d differ" % bad)


def test_timestamp():
    # Fraction at 1/1024 lag: halves round away from zero, the magnitude stops at 1024
    cases = [((1, 2048), 1), ((-1, 2048), -1), ((1, 2049), 0), ((3, 2), 1024), ((-3, 2), -1024),
             ((7, 0), 0), ((7, -5), 0), ((0, 9), 0), ((100, 300), 341)]
    got = [core.fit_fraction(num, den) for (num, den), _ in cases]
    check("fraction at 1/1024 lag, hand cases", got == [want for _, want in cases], str(got))

    # Mean residual at 1/1024 sample: 2^19 units of 2^-30 are half a step
    half = 1 << 19
    cases = [((half, 1), 1), ((half - 1, 1), 0), ((-half, 1), 0), ((-half - 1, 1), -1),
             ((3 * 5 * (1 << 20) + 3 * half, 3), 6), ((-3 * (1 << 29), 3), -512),
             ((3 * ((1 << 29) - 1), 3), 512)]
    got = [core.resid_q10(rsum, count) for (rsum, count), _ in cases]
    check("RESID_Q10 hand cases and range ends", got == [want for _, want in cases], str(got))
    rng = np.random.default_rng(4)
    bad = 0
    for _ in range(2000):
        count = int(rng.integers(1, 16385))
        rsum = int(rng.integers(-(1 << 29), 1 << 29)) * count + int(rng.integers(-count, count))
        want = nearest(Fraction(rsum, count * (1 << 30)) * 1024)
        bad += core.resid_q10(rsum, count) != want or core.q10_to_q6(want) != nearest(
            Fraction(want, 16))
    check("RESID_Q10 and RESID_Q6 against exact fractions", bad == 0, "%d differ" % bad)

    # One rounding: 10248 - 7 is 640.06 of 1/64, where FP_Q6 641 less RESID_Q6 0 would be 641
    check("TS_Q6 rounded once", core.timestamp_q6(0, 10248, 7) == 640
          and core.q10_to_q6(10248) == 641 and core.q10_to_q6(7) == 0)
    check("TS_Q6 halves round towards plus infinity",
          [core.timestamp_q6(0, fine, 0) for fine in (8, -8, -9, 24, -24)]
          == [1, 0, (1 << 64) - 1, 2, (1 << 64) - 1])
    check("TS_Q6 wraps modulo 2^64", core.timestamp_q6(1 << 58, 40, 8) == 2
          and core.timestamp_q6((1 << 58) - 1, 0, 0) == (1 << 64) - 64)


def test_frame():
    rng = np.random.default_rng(9)
    desc = default_desc(SEG_LEN0=1024, WINDOW=256, FP_SHIFT=4, PLACE_LAG=108, SB_SPAN=12)
    key = bytes(range(16))
    profile = (np.array([0.0, 5.0]), np.array([1.0, 0.5j]))
    frame = channel.Frame(desc, key, rng, snr_db=5.0, path_lag=100.0, profile=profile)
    rec, snap, met, info = core.run_frame(desc, key, channel.mf_taps(), *channel.fit_templates(),
                                          frame.x_i, frame.x_q)
    lag = rec["FP_Q6"] / 64.0
    check("clean frame finds the first path", rec["STATUS"] == fd.ST_OK and 100 < lag < 112,
          "lag %.2f" % lag)
    check("clean frame passes the checks", rec["PASS"] == 1, "reason %x" % rec["REASON"])
    check("snapshot and metrics sizes", len(snap) == 256 and len(met) == 128)

    # Recompute the timestamp fields with exact fractions, at a drift that leaves a residual
    desc = dict(desc, DRIFT=channel.ppm_fields(-35.0)[0], STS_OFFSET=3)
    frame = channel.Frame(desc, key, rng, snr_db=5.0, ppm=-35.0, path_lag=100.3, profile=profile)
    inc, phase = channel.nco_fields(frame)
    desc.update({"NCO_INC": inc, "NCO_PHASE0": phase})
    frame_ts = (1 << 48) - 5
    rec, _, _, info = core.run_frame(desc, key, channel.mf_taps(),
                                     *channel.fit_templates(), frame.x_i, frame.x_q,
                                     frame_ts=frame_ts)
    used = info["used"]
    fpr = info["fp"]
    resid = nearest(Fraction(int(info["resid"][used].sum()), int(used.sum()) << 30) * 1024)
    frac = 0
    if fpr["DEN"] > 0:
        frac = min(nearest(Fraction(1024 * abs(fpr["NUM"]), fpr["DEN"])), 1024)
        frac = frac if fpr["NUM"] >= 0 else -frac
    fine = 1024 * fpr["ANCHOR"] + frac
    start = frame_ts + desc["STS_OFFSET"]
    want = {"TS_Q6": (start * 64 + nearest(Fraction(fine - resid, 16))) % (1 << 64),
            "FP_Q6": nearest(Fraction(fine, 16)), "RESID_Q6": nearest(Fraction(resid, 16))}
    got = {name: rec.get(name) for name in want}
    check("timestamp fields against exact fractions", rec["STATUS"] == fd.ST_OK and got == want,
          "%s, expected %s" % (got, want))


def main():
    print("model self-test")
    for test in (test_layout, test_keystream, test_cos, test_positions, test_correlate, test_mf,
                 test_blocks, test_first_path, test_timestamp, test_frame):
        test()
    return check.verdict()


if __name__ == "__main__":
    sys.exit(main())
