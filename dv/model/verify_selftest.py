"""Self-checks of the verify mode against the inline model and hand-built streams."""

import math
import sys

from fractions import Fraction

import numpy as np

from . import channel, core, verify
from . import fields as fd
from .selfcheck import Checks
from .verify_vectors import verify_desc

check = Checks(56)


def small_desc(**overrides):
    desc = verify_desc(WINDOW=256, SEG_LEN0=128, FP_SHIFT=0, SPACING=1)
    desc.update(overrides)
    return desc


def frame(desc, key, seed=3, **kwargs):
    rng = np.random.default_rng(seed)
    sample = channel.Frame(desc, key, rng, snr_db=kwargs.pop("snr_db", 5.0), **kwargs)
    last = verify.span_end(desc)
    return sample.x_i[:last + 1], sample.x_q[:last + 1]


def noise(count, seed=5):
    rng = np.random.default_rng(seed)
    return rng.integers(-128, 128, count), rng.integers(-128, 128, count)


def test_binding(key):
    """Binding at every sample of a beat, across the wrap, with pre-roll dropped."""
    for earliest in (0x1000, 0x1001, 0x1002, 0x1003, (1 << 48) - 2, (1 << 48) - 300):
        desc = small_desc(EARLIEST=earliest & verify.TS_MASK)
        x_i, x_q = frame(desc, key)
        for pre in (0, 1, 5, 130):
            head_i, head_q = noise(pre)
            beats = verify.capture(earliest - pre, np.concatenate([head_i, x_i]),
                                   np.concatenate([head_q, x_q]))
            out = verify.StreamModel(beats).run(desc)
            same = (out.status == fd.ST_OK and out.x_i == list(x_i) and out.x_q == list(x_q))
            check("binding at %012x after %d earlier samples" % (earliest, pre), same)


def test_errors(key):
    desc = small_desc(EARLIEST=0x8000)
    x_i, x_q = frame(desc, key)
    last = verify.span_end(desc)

    # Dropped capture then the frame
    n_i, n_q = noise(64)
    beats = verify.capture(0x8000 - 64, n_i, n_q) + verify.capture(0x8000, x_i, x_q)
    model = verify.StreamModel(beats)
    out = model.run(desc)
    check("capture ending before EARLIEST is dropped", out.status == fd.ST_OK
          and out.x_i == list(x_i) and out.bind_beat > 17)
    check("stream fully consumed", model.index == len(beats))

    # Capture that reaches EARLIEST at its last sample binds, then ends early
    beats = verify.capture(0x8000 - 63, n_i, n_q)
    out = verify.StreamModel(beats).run(desc)
    check("capture reaching EARLIEST at its TLAST gives SAMPLE_GAP",
          out.status == fd.ST_SAMPLE_GAP and out.bound and len(out.x_i) == 1)

    # First sample after EARLIEST, also across the wrap
    for start, earliest in ((0x8001, 0x8000), (3, (1 << 48) - 1)):
        out = verify.StreamModel(verify.capture(start, x_i, x_q)).run(
            small_desc(EARLIEST=earliest))
        check("first sample %x after EARLIEST %x" % (start, earliest),
              out.status == fd.ST_SAMPLE_GAP and not out.bound)

    # Repeated tags change nothing, a jump inside the span is an error
    repeats = [(k, 0x8000 + 4 * k) for k in (1, 7, 50)]
    out = verify.StreamModel(verify.capture(0x8000, x_i, x_q, tags=repeats)).run(desc)
    check("repeated tags change nothing", out.status == fd.ST_OK and out.x_i == list(x_i))
    out = verify.StreamModel(verify.capture(0x8000, x_i, x_q, tags=[(50, 0x8000 + 204)])).run(desc)
    check("tag jump inside the span", out.status == fd.ST_SAMPLE_GAP and len(out.x_i) == 200)

    # Before binding, a tag with another value restarts the timestamp
    lead_i, lead_q = noise(16)
    joined_i = np.concatenate([lead_i, x_i])
    joined_q = np.concatenate([lead_q, x_q])
    out = verify.StreamModel(verify.capture(0x100, joined_i, joined_q,
                                            tags=[(4, 0x8000)])).run(desc)
    check("tag jump before binding restarts the timestamp",
          out.status == fd.ST_OK and out.x_i == list(x_i))
    out = verify.StreamModel(verify.capture(0x100, joined_i, joined_q,
                                            tags=[(4, 0x8004)])).run(desc)
    check("tag jump past EARLIEST before binding",
          out.status == fd.ST_SAMPLE_GAP and not out.bound)

    # SAT_CNT of a job that bound and then saw a jump
    clipped_i = x_i.copy()
    clipped_i[[3, 150, 199, 200, 400]] = 127
    out = verify.StreamModel(verify.capture(0x8000, clipped_i, x_q,
                                            tags=[(50, 0x9000)])).run(desc)
    check("SAT_CNT counts the span up to the gap",
          out.status == fd.ST_SAMPLE_GAP and out.sat_cnt == verify.saturated(clipped_i[:200],
                                                                           x_q[:200]),
          "%d" % out.sat_cnt)

    # A jump after the span is dropped with the remainder
    tail_i, tail_q = noise(40)
    longer_i = np.concatenate([x_i, tail_i])
    longer_q = np.concatenate([x_q, tail_q])
    count = -(-len(longer_i) // 4)
    beats = verify.capture(0x8000, longer_i, longer_q, tags=[(count - 1, 5)])
    model = verify.StreamModel(beats)
    out = model.run(desc)
    check("tag jump after the span is dropped",
          out.status == fd.ST_OK and model.index == len(beats) and not model.open)

    # Early TLAST, one sample short of the span
    beats = verify.capture(0x8000, x_i[:last], x_q[:last])
    out = verify.StreamModel(beats).run(desc)
    short = (last % 4 == 0 and out.status == fd.ST_SAMPLE_GAP and out.bound) or \
        (last % 4 != 0 and out.status is not None)
    check("TLAST one sample before the span's end", short, "span end %d" % last)

    # Orphan data beats are dropped
    beats = verify.orphan_beats(np.random.default_rng(1), 3) + verify.capture(0x8000, x_i, x_q)
    out = verify.StreamModel(beats).run(desc)
    check("data beats outside a capture are dropped", out.status == fd.ST_OK
          and out.x_i == list(x_i))

    # Saturation counted over the span only
    head_i = np.full(8, 127)
    head_q = np.zeros(8, dtype=np.int64)
    beats = verify.capture(0x8000 - 8, np.concatenate([head_i, x_i, head_i]),
                           np.concatenate([head_q, x_q, head_q]))
    out = verify.StreamModel(beats).run(desc)
    check("SAT_CNT ignores samples outside the span",
          out.sat_cnt == verify.saturated(x_i, x_q), "%d" % out.sat_cnt)


def test_against_inline(key, taps, tpl0, tpl1):
    """With PLACE_LAG at the inline build's first path, the checker fields agree."""
    for seed, spacing, nseg, window in ((1, 1, 0, 512), (2, 0, 2, 256), (3, 2, 3, 1024)):
        drift, _ = channel.ppm_fields(-20.0 + 10 * seed)
        desc = verify_desc(SPACING=spacing, NSEG=nseg, WINDOW=window, SEG_LEN0=300,
                           SEG_LEN1=200, SEG_LEN2=64, SEG_LEN3=100, GAP0=40, GAP1=7, GAP2=300,
                           DRIFT=drift, FP_SHIFT=core_fp_shift(664), PLACE_LAG=120,
                           SEED=0x500 * seed, EARLIEST=0x123456789AB, MET_EN=1)
        x_i, x_q = frame(desc, key, seed, ppm=-20.0 + 10 * seed, path_lag=100.0)
        inline = core.run_frame(desc, key, taps, tpl0, tpl1, x_i, x_q)
        lead = inline[3]["fp"].get("L", 0)
        desc["PLACE_LAG"] = max(lead, desc["PRE_OFFSET"])
        inline = core.run_frame(desc, key, taps, tpl0, tpl1, x_i, x_q,
                                frame_ts=desc["EARLIEST"])
        rec, metrics, _ = verify.run_job(desc, key, taps, x_i, x_q)
        check("metrics block equals the inline one, seed %d" % seed, metrics == inline[2])
        same = ["RESID_Q6", "SAT_CNT", "FRAME_TS", "STROBES"]
        if inline[0]["STATUS"] == fd.ST_OK and lead == desc["PLACE_LAG"]:
            same += ["PASS", "REASON", "E_F", "EARLY", "N", "AGREE", "DISP_CNT", "CNT", "T_I",
                     "T_Q"]
        diff = [name for name in same if rec.get(name, 0) != inline[0].get(name, 0)]
        check("record fields equal the inline ones, seed %d (%d fields)" % (seed, len(same)),
              not diff, " ".join(diff))
        # Round the mean residual to 1/1024 sample and then to 1/64, with exact fractions
        resid = core.pulse_positions(desc)[1]
        fine = math.floor(Fraction(int(resid.sum()), len(resid) << 30) * 1024 + Fraction(1, 2))
        want = math.floor(Fraction(fine, 16) + Fraction(1, 2))
        check("RESID_Q6 against exact fractions, seed %d" % seed, rec["RESID_Q6"] == want,
              "%d, expected %d" % (rec["RESID_Q6"], want))
        beats = fd.pack_record(rec)
        check("TS_Q6, FP_Q6, PEAK_LAG, floor and THR zero, seed %d" % seed,
              beats[2] == 0 and beats[3] >> 48 == 0 and beats[3] & 0xFFFFFFFF == 0
              and beats[4] == 0)


def core_fp_shift(npulses):
    return max(0, int(np.ceil(np.log2(npulses))) - 6)


def test_validation():
    good = small_desc()
    check("verify descriptor valid", verify.validate(good))
    check("PLACE = 1 invalid", not verify.validate(dict(good, PLACE=1, NSEG=1)))
    check("EARLY_EN clear invalid", not verify.validate(dict(good, EARLY_EN=0)))


def main():
    key = bytes(range(16))
    taps = channel.mf_taps()
    tpl0, tpl1 = channel.fit_templates()
    test_validation()
    test_binding(key)
    test_errors(key)
    test_against_inline(key, taps, tpl0, tpl1)
    return check.verdict()


if __name__ == "__main__":
    sys.exit(main())
