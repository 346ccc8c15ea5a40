"""Verify build: stream binding, jobs and records."""

import numpy as np

from . import core
from . import fields as fd

TS_MOD = 1 << 48
TS_MASK = TS_MOD - 1
SAMPLES_PER_BEAT = 4

# Beat flags for the testbench
FLAG_NO_STALL = 1
FLAG_SPAN_END = 2
FLAG_BIND = 4


def earlier(t, e):
    """Wrap-safe: timestamp t is earlier than e."""
    return ((t - e) & TS_MASK) >= (1 << 47)


def validate(desc):
    """Validation of the verify build: no previous-segment placement, EARLY_EN set."""
    return fd.validate(desc, verify_build=True) and bool(desc["EARLY_EN"])


def span_end(desc):
    """Frame-relative index of the last sample of the span."""
    pos = core.pulse_positions(desc)[0]
    return int(pos[-1]) + desc["WINDOW"]


def run_job(desc, key, taps, x_i, x_q, seq=0):
    """Record and metrics block of a bound verify job with its whole span.

    x_i and x_q hold the frame-relative samples n = 0 to the span's end.
    """
    window = desc["WINDOW"]
    pos, resid, _ = core.pulse_positions(desc)
    npulses = len(pos)
    pol = core.polarities(key, desc["SEED"], npulses)
    last = int(pos[-1]) + window
    if len(x_i) <= last:
        raise ValueError("samples end at %d, span ends at %d" % (len(x_i) - 1, last))
    y_i, y_q, sat_cnt = core.front_end(x_i[:last + 1], x_q[:last + 1], desc, taps, last)

    # Residual over every pulse, as the inline build with register placement
    resid_q6 = core.q10_to_q6(core.resid_q10(int(resid.sum()), npulses))

    # Checker at the host's candidate
    base = desc["PLACE_LAG"] - desc["PRE_OFFSET"]
    acc = core.checker_accumulate(y_i, y_q, pos, pol, base, desc["OVR_THR"])
    met = core.checker_metrics(acc, desc, desc["PLACE_LAG"], base, npulses)
    span_beats = []
    if desc.get("SPAN_EN") and not met["REASON"] >> fd.RSN_OUTSIDE & 1:
        met, span_beats = span_tests(desc, acc, met, desc["PRE_OFFSET"], npulses)

    rec = {"SEQ": seq, "TAG": desc["TAG"], "STATUS": fd.ST_OK,
           "PASS": int(met["REASON"] == 0), "FRAME_TS": desc["EARLIEST"], "STROBES": 0,
           "RESID_Q6": resid_q6, "SAT_CNT": sat_cnt, "N": npulses}
    rec.update(met)

    metrics = []
    for j in range(64):
        metrics.append(core.word32(int(acc["T_I"][j])) | core.word32(int(acc["T_Q"][j])) << 32)
        metrics.append(int(acc["E"][j]) | int(acc["CNT"][j]) << 32)
    metrics.extend(span_beats)
    info = {"base": base, "pos": pos, "pol": pol, "span_end": last, "acc": acc,
            "met": met, "npulses": npulses}
    return rec, metrics, info


def span_tests(desc, acc, met, index, count):
    """Span tests at the host's candidate, with the host's terms in EXPL and COH_MIN."""
    if index + desc["CHK_SPAN"] > 63:
        met = {key: 0 for key in met}
        met["REASON"] = 1 << fd.RSN_OUTSIDE
        return met, []
    lags = {k: {"E": int(acc["E"][index + k]), "T_I": int(acc["T_I"][index + k]),
                "T_Q": int(acc["T_Q"][index + k]), "ALIAS": 0}
            for k in core.span_offsets(desc, index)}
    fail_span, fail_pre, margins = core.checker_span(lags, dict(desc, JITTER=0), count)
    met = dict(met)
    if fail_span:
        met["REASON"] |= 1 << fd.RSN_SPAN
    if fail_pre:
        met["REASON"] |= 1 << fd.RSN_PRE
    t_i, t_q = lags[0]["T_I"], lags[0]["T_Q"]
    if core.weak_first_path(0, 0, t_i, t_q, count, desc):
        met["REASON"] |= 1 << fd.RSN_WEAK
    return met, core.span_beats(desc, margins, t_i * t_i + t_q * t_q)


def saturated(i, q):
    i = np.asarray(i, dtype=np.int64)
    q = np.asarray(q, dtype=np.int64)
    return int(np.count_nonzero((i == -128) | (i == 127) | (q == -128) | (q == 127)))


def pack_samples(i, q):
    """tdata of one data beat, sample k in bits 16k+15:16k, I in the low byte."""
    data = 0
    for k in range(SAMPLES_PER_BEAT):
        data |= ((int(i[k]) & 0xFF) | (int(q[k]) & 0xFF) << 8) << (16 * k)
    return data


class Beat:
    """One stream beat and its testbench flags."""

    __slots__ = ("user", "last", "data", "gap", "flags", "ts", "i", "q")

    def __init__(self, user, last, data, ts=None, i=None, q=None):
        self.user = user
        self.last = last
        self.data = data
        self.gap = 0
        self.flags = 0
        self.ts = ts
        self.i = i
        self.q = q


def tag_beat(ts):
    return Beat(1, 0, ts & TS_MASK, ts & TS_MASK)


def capture(start, x_i, x_q, tags=()):
    """A tag beat at timestamp start and data beats of x, padded to whole beats.

    tags lists (beat index, value) pairs: a tag beat with that value is put
    before data beat index, and later beats carry on from that value.
    """
    count = -(-len(x_i) // SAMPLES_PER_BEAT)
    pad = count * SAMPLES_PER_BEAT - len(x_i)
    x_i = np.concatenate([np.asarray(x_i, dtype=np.int64), np.zeros(pad, dtype=np.int64)])
    x_q = np.concatenate([np.asarray(x_q, dtype=np.int64), np.zeros(pad, dtype=np.int64)])
    inserted = dict(tags)
    beats = [tag_beat(start)]
    ts = start & TS_MASK
    for index in range(count):
        if index in inserted:
            ts = inserted[index] & TS_MASK
            beats.append(tag_beat(ts))
        k = SAMPLES_PER_BEAT * index
        i = x_i[k:k + SAMPLES_PER_BEAT]
        q = x_q[k:k + SAMPLES_PER_BEAT]
        beat = Beat(0, int(index == count - 1), pack_samples(i, q), ts, i, q)
        beats.append(beat)
        ts = (ts + SAMPLES_PER_BEAT) & TS_MASK
    return beats


def orphan_beats(rng, count):
    """Data beats with no capture open, which the port drops."""
    beats = []
    for _ in range(count):
        i = rng.integers(-128, 128, SAMPLES_PER_BEAT)
        q = rng.integers(-128, 128, SAMPLES_PER_BEAT)
        beats.append(Beat(0, 0, pack_samples(i, q), None, i, q))
    return beats


class Outcome:
    """What the stream did to one armed job."""

    def __init__(self):
        self.bound = False
        self.status = None
        self.x_i = []
        self.x_q = []
        self.sat_cnt = 0
        self.bind_beat = None
        self.end_beat = None


class StreamModel:
    """Binding, discards and errors of an armed verify job over a beat sequence.

    The port holds TREADY low while no job is armed, so the beats a job sees
    do not depend on when it was armed. The model walks the beats from a
    position, returns the job's outcome and leaves the position after the
    last beat the job consumed, including a capture remainder dropped after
    the span.
    """

    def __init__(self, beats):
        self.beats = beats
        self.index = 0
        self.open = False
        self.next_ts = 0

    def run(self, desc):
        earliest = desc["EARLIEST"] & TS_MASK
        last = span_end(desc)
        out = Outcome()
        n = 0
        while self.index < len(self.beats):
            position = self.index
            beat = self.beats[position]
            self.index += 1

            # Tag beats
            if beat.user:
                if self.open and beat.data == self.next_ts:
                    continue
                if out.bound:
                    out.status = fd.ST_SAMPLE_GAP
                    out.end_beat = position
                    self.open = True
                    self.next_ts = beat.data
                    self.drop_capture()
                    break
                self.open = True
                self.next_ts = beat.data
                continue

            # Data beats outside a capture
            if not self.open:
                continue
            ts = self.next_ts
            self.next_ts = (ts + SAMPLES_PER_BEAT) & TS_MASK
            if not out.bound and earlier(earliest, ts):
                out.status = fd.ST_SAMPLE_GAP
                out.end_beat = position
                self.open = not beat.last
                self.drop_capture()
                break
            start = 0
            if not out.bound:
                offset = (earliest - ts) & TS_MASK
                if offset < SAMPLES_PER_BEAT:
                    out.bound = True
                    out.bind_beat = position
                    start = offset
                elif beat.last:
                    self.open = False
                    continue
                else:
                    continue
            for k in range(start, SAMPLES_PER_BEAT):
                if n > last:
                    break
                out.x_i.append(int(beat.i[k]))
                out.x_q.append(int(beat.q[k]))
                n += 1
            if n > last:
                out.status = fd.ST_OK
                out.end_beat = position
                self.open = not beat.last
                self.drop_capture()
                break
            if beat.last:
                out.status = fd.ST_SAMPLE_GAP
                out.end_beat = position
                self.open = False
                break
        out.sat_cnt = saturated(out.x_i, out.x_q)
        return out

    def drop_capture(self):
        """Skip the rest of an open capture up to its TLAST."""
        while self.open and self.index < len(self.beats):
            beat = self.beats[self.index]
            self.index += 1
            if beat.last:
                self.open = False
