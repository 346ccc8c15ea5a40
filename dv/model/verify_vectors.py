"""Verify build test vectors: register program, stream files and expected memory."""

import argparse
import os
import sys

import numpy as np

from . import channel, verify
from . import fields as fd
from . import vectors
from .jobs import Block
from .vectors import MASK64, MET_BASE, RING_BASE, RING_SIZE, SNAP_BASE, auto_fp_shift

CONFIG_VERIFY = 1
CONFIG_WINDOW = 1024 << 16
CONFIG_MASK = 0xFFFFFFFF
SNAP_CHECK_BEATS = 16


def verify_desc(**overrides):
    """A legitimate verify-build descriptor with the default thresholds."""
    desc = vectors.default_desc(EARLY_EN=1, EARLIEST=0x100000, PLACE_LAG=110)
    desc.update(overrides)
    return desc


class VerifyScenario(vectors.Scenario):
    """Register program, stream files and expected words of one verify test."""

    def __init__(self, name, seed, outdir):
        super().__init__(name, seed, outdir)
        self.beats = []
        self.flushed = 0
        self.streams = 0
        self.model = verify.StreamModel(self.beats)
        self.gap_mode = "full"
        self.untouched = []

    # Stream primitives
    def set_gaps(self, mode):
        """Inter-beat idle cycles of beats added from now: full, random or burst."""
        self.gap_mode = mode

    def gap(self):
        if self.gap_mode == "full":
            return 1
        if self.gap_mode == "burst":
            return 0
        draw = self.rng.random()
        if draw < 0.6:
            return 1
        if draw < 0.8:
            return 0
        return int(self.rng.integers(2, 24))

    def add(self, beats):
        for beat in beats:
            beat.gap = self.gap()
        self.beats.extend(beats)
        return beats

    def flush(self):
        """Write the beats added since the last flush and queue them on the driver."""
        if self.flushed == len(self.beats):
            return
        path = os.path.join(self.outdir, "stream_%d.txt" % self.streams)
        self.streams += 1
        with open(path, "w") as out:
            for beat in self.beats[self.flushed:]:
                out.write("%d %d %d %d %016x\n" % (beat.gap, beat.user, beat.last, beat.flags,
                                                   beat.data))
        self.flushed = len(self.beats)
        self.lines.append("S %s" % os.path.basename(path))

    def stream_drain(self, timeout=vectors.POLL_TIMEOUT):
        self.lines.append("E %d" % timeout)

    def tready_low(self, cycles):
        self.lines.append("U %d" % cycles)

    def wait_count(self, addr, value, timeout=vectors.POLL_TIMEOUT):
        """Read until a counter register reaches value, since records can outrun the polls."""
        self.lines.append("G %03x %08x %d" % (addr, value, timeout))

    def wait_bind(self, name, timeout=vectors.POLL_TIMEOUT):
        """Wait until the driver loads the next beat flagged as holding EARLIEST, and
        keep the cycle from which it is offered as name."""
        self.lines.append("J %s %d" % (name, timeout))

    def latency_next(self, limit=vectors.LATENCY_LIMIT):
        self.lines.append("L %d" % limit)

    def not_written(self, addr, beats):
        self.lines.append("N %x %d" % (addr, beats))

    def finish(self):
        """Every beat written must have been taken by the port by the end, and
        no snapshot, and no metrics block of a job that did not end OK, written."""
        self.note("stream drained")
        self.stream_drain(20000)
        for addr, beats in self.untouched:
            self.not_written(addr, beats)
        return super().finish()

    # Block setup
    def setup(self, key_slots=(0,)):
        self.note("identity and ring")
        self.read(fd.A_ID, fd.ID_VALUE)
        self.read(fd.A_CONFIG, CONFIG_VERIFY | CONFIG_WINDOW, CONFIG_MASK)
        self.write(fd.A_RING_BASE_LO, RING_BASE)
        self.write(fd.A_RING_BASE_HI, 0)
        self.write(fd.A_RING_SIZE, RING_SIZE)
        self.note("matched filter taps")
        for k, tap in enumerate(self.taps):
            self.write(fd.A_MF_TAP0 + 4 * k, tap & 0xFF)
        self.write(fd.A_MF_COMMIT, 1)
        self.write(fd.A_IRQ_ENABLE, 1 << fd.IRQ_VERDICT)
        for slot in key_slots:
            self.load_key(slot)

    # Jobs
    def push_job(self, desc):
        """Push a descriptor; returns the job, armed or with its INVALID or KEY record.

        The metrics block moves to a region of its own for every sequence
        number, so a block that is never written cannot match an older one."""
        if desc["MET_EN"]:
            desc = dict(desc, MET_ADDR=desc["MET_ADDR"] + 0x2000 * self.block.next_seq)
        job = self.push(desc)
        job.armed = False
        if not verify.validate(job.desc) or \
                not fd.validate_span(job.desc, True, self.block.taps):
            job.record = {"SEQ": job.seq, "STATUS": fd.ST_INVALID, "TAG": job.desc["TAG"]}
        elif not self.block.keys.reserve(job.desc):
            job.record = {"SEQ": job.seq, "STATUS": fd.ST_KEY, "TAG": job.desc["TAG"]}
        else:
            job.armed = True
        return job

    def resolve(self, job):
        """Run the stream model for an armed job and form its expected record."""
        out = self.model.run(job.desc)
        job.outcome = out
        if out.status is None:
            raise ValueError("job %d: the stream ends before the job does" % job.seq)
        if out.status == fd.ST_OK:
            key = self.block.keys.keys[job.desc["SLOT"]]
            rec, metrics, info = verify.run_job(job.desc, key, self.taps,
                                                np.array(out.x_i), np.array(out.x_q), job.seq)
            job.record, job.metrics, job.info = rec, metrics, info
            self.beats[out.end_beat].flags |= verify.FLAG_SPAN_END
        elif out.bound:
            job.record = {"SEQ": job.seq, "STATUS": fd.ST_SAMPLE_GAP, "TAG": job.desc["TAG"],
                          "FRAME_TS": job.desc["EARLIEST"], "STROBES": 0,
                          "SAT_CNT": out.sat_cnt}
        else:
            job.record = {"SEQ": job.seq, "STATUS": fd.ST_SAMPLE_GAP, "TAG": job.desc["TAG"]}
        return out

    def mark_no_stall(self, first, last):
        for beat in self.beats[first:last + 1]:
            beat.flags |= verify.FLAG_NO_STALL

    def next_record(self):
        """Wait for the next record to be written and return its ring slot."""
        slot = self.records % RING_SIZE
        self.records += 1
        self.wait_count(fd.A_CNT_RECORDS, self.records)
        return slot

    def ring_words(self, record, slot, masks=None):
        """Expected words of a record in a ring slot, all exact, since FRAME_TS is
        EARLIEST in this build; masks holds the mask of a beat by its index."""
        words = []
        for k, beat in enumerate(fd.pack_record(record)):
            mask = MASK64 if masks is None else masks.get(k, MASK64)
            words.append((RING_BASE + 64 * slot + 8 * k, beat, mask, vectors.KIND_EXACT))
        return words

    def expect_record(self, job, masks=None):
        """Wait for the job's record and compare it, with its metrics block; returns the
        record's address."""
        slot = self.next_record()
        words = self.ring_words(job.record, slot, masks)
        if job.record["STATUS"] == fd.ST_OK and job.desc["MET_EN"]:
            self.wait_write(job.desc["MET_ADDR"] + 8 * len(job.metrics))
            words += self.block_words(job.desc["MET_ADDR"], job.metrics, job.seq)
        self.expect(words)
        if job.desc["SNAP_EN"]:
            self.untouched.append((job.desc["SNAP_ADDR"], SNAP_CHECK_BEATS))
        if job.desc["MET_EN"] and job.record["STATUS"] != fd.ST_OK:
            self.untouched.append((job.desc["MET_ADDR"], 129))
        return RING_BASE + 64 * slot

    def expect_cut_record(self, job):
        """Record of a bound job cut short by an abort or a zeroize. How far the stream
        got decides its SAT_CNT, so the field is compared with the rise of CNT_SAT from
        the value kept as sat_before ahead of the job's push."""
        addr = self.expect_record(job, masks={6: 0xFFFF << 48 ^ MASK64})
        self.keep_word("sat_cnt", addr + 48, 48, 16)
        self.keep("sat_after", fd.A_CNT_SAT)
        self.check("$sat_after", "eq", "$sat_before", "$sat_cnt")

    def frame(self, desc, pre=0, tail=0, sat=0, **kwargs):
        """Channel samples from n = -pre to the span's end plus tail, with
        saturated samples outside the span so that SAT_CNT must ignore them,
        and sat more inside it."""
        frame = self.frame_samples(desc, **kwargs)
        last = verify.span_end(desc)
        x_i = frame.x_i[:last + 1].copy()
        x_q = frame.x_q[:last + 1].copy()
        for index in self.rng.integers(0, last + 1, sat):
            x_i[index] = int(self.rng.choice([-128, 127]))
        head_i = self.rng.integers(-60, 60, pre)
        head_q = self.rng.integers(-60, 60, pre)
        tail_i = self.rng.integers(-60, 60, tail)
        tail_q = self.rng.integers(-60, 60, tail)
        if pre:
            head_i[int(self.rng.integers(0, pre))] = 127
        if tail:
            tail_q[int(self.rng.integers(0, tail))] = -128
        return (np.concatenate([head_i, x_i, tail_i]), np.concatenate([head_q, x_q, tail_q]),
                frame)

    def tuned(self, desc, **kwargs):
        """Set NCO_INC and NCO_PHASE0 from a probe of the channel, as a modem would."""
        probe = self.frame_samples(desc, **kwargs)
        inc, phase = channel.nco_fields(probe)
        desc.update({"NCO_INC": inc, "NCO_PHASE0": phase})
        return desc

    def simple_job(self, desc, frame_kwargs=None, pre=13, tail=9, repeats=0, latency=False,
                   no_stall=False, wait_armed=True):
        """One job on one capture that covers its span."""
        frame_kwargs = frame_kwargs or {"snr_db": 5.0}
        job = self.push_job(desc)
        if not job.armed:
            self.expect_record(job)
            return job
        x_i, x_q, _ = self.frame(job.desc, pre, tail, **frame_kwargs)
        start = job.desc["EARLIEST"] - pre
        count = -(-len(x_i) // 4)
        tags = []
        for _ in range(repeats):
            index = int(self.rng.integers(1, count))
            tags.append((index, start + 4 * index))
        first = len(self.beats)
        self.add(verify.capture(start, x_i, x_q, tags=tags))
        out = self.resolve(job)
        if no_stall:
            self.mark_no_stall(first, out.end_beat)
        if wait_armed:
            self.poll(fd.A_STATUS, fd.STATUS_ARMED, fd.STATUS_ARMED)
        if latency:
            self.latency_next()
        self.flush()
        self.expect_record(job)
        self.write(fd.A_IRQ_STATUS, 0x1F)
        return job


def finish_ring(sc, job):
    sc.expect_record(job)
    sc.write(fd.A_IRQ_STATUS, 0x1F)


SCENARIOS = {}


def scenario(name):
    def register(func):
        SCENARIOS[name] = func
        return func
    return register


def random_desc(sc, k, max_pulses):
    """A random verify descriptor over the full parameter range."""
    rng = sc.rng
    spacing = int(rng.integers(0, 3))
    chips = 4 << spacing
    nseg = int(rng.integers(0, 4))
    lengths = [int(round(np.exp(rng.uniform(np.log(64), np.log(4096))))) for _ in range(4)]
    total = sum(lengths[:nseg + 1])
    if total > max_pulses:
        scale = max_pulses / total
        lengths = [max(64, int(v * scale)) for v in lengths]
    window = 128 * int(rng.integers(2, min(8, chips) + 1))
    ppm = float(rng.choice([-40.0, 40.0])) if rng.random() < 0.2 else float(rng.uniform(-40, 40))
    drift, _ = channel.ppm_fields(ppm)
    dc_log2 = int(rng.integers(4, 11))
    path = float(rng.uniform(30, window - 80))
    pre_offset = int(rng.integers(4, 64))
    early_span = int(rng.integers(0, min(pre_offset, 12) + 1))
    place_lag = int(round(path + 7.5)) + int(rng.integers(-8, 9))
    place_lag = int(np.clip(place_lag, pre_offset, window - 64 + pre_offset))
    npulses = sum(lengths[:nseg + 1])
    earliest = int(rng.integers(0, 1 << 48))
    if rng.random() < 0.15:
        earliest = (1 << 48) - int(rng.integers(0, 400))
    desc = verify_desc(
        SPACING=spacing, NSEG=nseg, WINDOW=window, DRIFT=drift, TAG=0x4000 + k,
        SEG_LEN0=lengths[0], SEG_LEN1=lengths[1], SEG_LEN2=lengths[2], SEG_LEN3=lengths[3],
        GAP0=int(rng.integers(0, 600)), GAP1=int(rng.integers(0, 600)),
        GAP2=int(rng.integers(0, 600)), DC_EN=int(rng.integers(0, 2)), DC_LOG2=dc_log2,
        STS_OFFSET=(1 << dc_log2) + 16 + int(rng.integers(0, 200)),
        MF_SHIFT=int(rng.integers(4, 7)), FP_SHIFT=auto_fp_shift(npulses),
        PLACE_LAG=place_lag, PRE_OFFSET=pre_offset, EARLY_SPAN=early_span,
        SEED=0x10000 * (k + 1), EARLIEST=earliest & verify.TS_MASK,
        E_NOISE=int(rng.integers(0, 3)) * int(rng.integers(0, 40 * npulses)),
        E_FLOOR=int(rng.integers(0, 2)) * int(rng.integers(0, 20 * npulses)),
        COH_THR=int(rng.integers(1, 4)), PHA_TOL=int(rng.integers(0, 4)),
        PHA_MIN=int(rng.integers(0, 12)), OVR_THR=int(rng.integers(100, 1000)),
        OVR_MAX=int(rng.integers(0, 64)),
        SNAP_EN=int(rng.random() < 0.2), MET_EN=int(rng.random() < 0.4),
        SNAP_ADDR=SNAP_BASE + 0x3000 * k + 8 * int(rng.integers(0, 512)),
        MET_ADDR=MET_BASE + 0x1000 * k + 8 * int(rng.integers(0, 512)))
    kwargs = {"snr_db": float(rng.uniform(-10, 10)), "ppm": ppm, "path_lag": path}
    if rng.random() < 0.3:
        kwargs.update({"attack": str(rng.choice(["cicada", "edlc"])),
                       "attack_db": float(rng.uniform(-10, 20))})
    sc.tuned(desc, **kwargs)
    return desc, kwargs


@scenario("random40")
def _random40(sc):
    """Forty random frames, each on its own capture with random TVALID gaps,
    repeated tags, dropped early captures and orphan beats.

    A frame holds at most 1,536 pulses, or 4,096 in every tenth frame, to keep
    the run near a minute; full_rate covers 16,384 pulses."""
    from . import span_vectors
    span_vectors.confine_taps(sc)
    sc.setup()
    sc.memory_mode(aw_ready=70, w_ready=70, b_delay=6)
    rng = sc.rng
    span_rng = np.random.default_rng([sc.seed, 0x5BA5])
    saturated = 0
    for k in range(40):
        max_pulses = 4096 if k % 10 == 3 else 1536
        desc, kwargs = random_desc(sc, k, max_pulses)

        # Draw the span fields from a generator of their own, so the jobs stay as they were
        mode = span_vectors.draw_span(span_rng, desc, sc.taps, verify_build=True)
        sc.note("random frame %d: spacing %d, %d segments, W %d, %d pulses, span check %s" % (
            k, 4 << desc["SPACING"], desc["NSEG"] + 1, desc["WINDOW"],
            sum(fd.seg_lengths(desc)), mode))
        sc.set_gaps(str(rng.choice(["full", "random", "burst"])))
        job = sc.push_job(desc)
        if not job.armed:
            raise ValueError("random frame %d does not arm" % k)

        # Captures before the frame: orphan beats and one that ends before EARLIEST
        if rng.random() < 0.3:
            sc.add(verify.orphan_beats(rng, int(rng.integers(1, 4))))
        if rng.random() < 0.3:
            length = 4 * int(rng.integers(1, 50))
            early = desc["EARLIEST"] - length - int(rng.integers(1, 50))
            noise = rng.integers(-128, 128, (2, length))
            sc.add(verify.capture(early, noise[0], noise[1]))

        pre = int(rng.integers(0, 40))
        tail = int(rng.integers(0, 40))
        x_i, x_q, _ = sc.frame(job.desc, pre, tail, sat=int(rng.integers(0, 12)), **kwargs)
        start = desc["EARLIEST"] - pre
        count = -(-len(x_i) // 4)
        tags = []
        for _ in range(int(rng.integers(0, 4))):
            index = int(rng.integers(1, count))
            tags.append((index, start + 4 * index))
        # A jump after the span is part of the dropped remainder
        last_index = (pre + verify.span_end(desc)) // 4
        if tail and rng.random() < 0.3 and last_index + 1 < count:
            tags.append((count - 1, int(rng.integers(0, 1 << 48))))
        tags = sorted(dict(tags).items())

        # Some captures open at an unrelated earlier time and jump to the frame before binding
        if rng.random() < 0.25:
            lead = 4 * int(rng.integers(1, 30))
            opened = desc["EARLIEST"] - int(rng.integers(lead + 1, 1 << 40))
            noise = rng.integers(-128, 128, (2, lead))
            x_i = np.concatenate([noise[0], x_i])
            x_q = np.concatenate([noise[1], x_q])
            tags = [(lead // 4, start)] + [(index + lead // 4, value) for index, value in tags]
            start = opened
        sc.add(verify.capture(start, x_i, x_q, tags=tags))
        out = sc.resolve(job)
        if out.status != fd.ST_OK:
            raise ValueError("random frame %d: status %d" % (k, out.status))
        sc.latency_next()
        sc.flush()
        sc.expect_record(job)
        sc.note("model %s" % span_vectors.reason_text(job.record))
        sc.write(fd.A_IRQ_STATUS, 0x1F)
        saturated += job.record["SAT_CNT"]
    sc.read(fd.A_CNT_FRAMES, 40)
    sc.read(fd.A_CNT_SAT, saturated)
    sc.read(fd.A_CNT_IGNORED, 0)
    sc.read(fd.A_CNT_IN_JOB, 0)
    sc.read(fd.A_CNT_MISSED, 0)


@scenario("sample_gap")
def _sample_gap(sc):
    """Every SAMPLE_GAP case, wrap-safe, each followed by a job that runs."""
    sc.setup()
    sc.set_gaps("random")
    base = verify_desc(WINDOW=256, SEG_LEN0=128, FP_SHIFT=0, SPACING=1, MET_EN=1,
                       MET_ADDR=MET_BASE)
    seed = 0x100
    tag = 0x6000
    late_cases = (
        ("first sample after EARLIEST", 0x200000, 0x200000 + 1),
        ("first sample after EARLIEST across the wrap", (1 << 48) - 6, 2),
        ("first tag past EARLIEST by one beat", 0x300000, 0x300000 + 4),
    )
    for text, earliest, start in late_cases:
        sc.note(text)
        job = sc.push_job(dict(base, EARLIEST=earliest, TAG=tag, SEED=seed))
        x_i, x_q, _ = sc.frame(job.desc, 0, 0, snr_db=5.0)
        sc.add(verify.capture(start, x_i[:300], x_q[:300]))
        out = sc.resolve(job)
        assert out.status == fd.ST_SAMPLE_GAP and not out.bound
        sc.flush()
        sc.expect_record(job)
        seed += 0x10
        tag += 1
        follow_up(sc, base, earliest + 0x10000, tag, seed)
        seed += 0x10
        tag += 1

    sc.note("tag jump past EARLIEST before binding")
    earliest = 0x380000
    job = sc.push_job(dict(base, EARLIEST=earliest, TAG=tag, SEED=seed))
    noise = sc.rng.integers(-128, 128, (2, 400))
    sc.add(verify.capture(earliest - 80, noise[0], noise[1], tags=[(10, earliest + 8)]))
    out = sc.resolve(job)
    assert out.status == fd.ST_SAMPLE_GAP and not out.bound
    sc.flush()
    sc.expect_record(job)
    seed += 0x10
    tag += 1
    follow_up(sc, base, earliest + 0x10000, tag, seed)
    seed += 0x10
    tag += 1

    bound_cases = ("tag jump forward", "tag jump across the wrap", "early TLAST",
                   "early TLAST one sample short", "tag jump backward")
    for index, text in enumerate(bound_cases):
        sc.note(text)
        earliest = 0x400000 + 0x20000 * index
        if "wrap" in text:
            earliest = (1 << 48) - 1000
        job = sc.push_job(dict(base, EARLIEST=earliest & verify.TS_MASK, TAG=tag, SEED=seed))
        last = verify.span_end(job.desc)
        pre = 4 + (-last) % 4
        x_i, x_q, _ = sc.frame(job.desc, pre, 0, sat=40, snr_db=5.0)
        start = earliest - pre
        cut = 4 * int(sc.rng.integers(30, (pre + last) // 4 - 4))
        if text.startswith("tag jump"):
            if "backward" in text:
                jump = start - 64
            elif "wrap" in text:
                jump = start + 4 * cut + 2048
            else:
                jump = start + cut + 4
            beats = verify.capture(start, x_i, x_q, tags=[(cut // 4, jump)])
            expected_sat = verify.saturated(x_i[pre:cut], x_q[pre:cut])
        else:
            keep = pre + last if "one sample" in text else cut
            beats = verify.capture(start, x_i[:keep], x_q[:keep])
            expected_sat = verify.saturated(x_i[pre:keep], x_q[pre:keep])
        sc.add(beats)
        out = sc.resolve(job)
        assert out.status == fd.ST_SAMPLE_GAP and out.bound
        assert out.sat_cnt == expected_sat
        sc.flush()
        sc.expect_record(job)
        seed += 0x10
        tag += 1
        follow_up(sc, base, (earliest + 0x10000) & verify.TS_MASK, tag, seed)
        seed += 0x10
        tag += 1
    sc.note("gaps near the end of a wide window whose checked lags end early")
    wide = dict(base, WINDOW=1024, PLACE_LAG=24, PRE_OFFSET=24)
    for index, text in enumerate(("early TLAST", "tag jump")):
        earliest = 0x600000 + 0x20000 * index
        job = sc.push_job(dict(wide, EARLIEST=earliest, TAG=tag, SEED=seed))
        last = verify.span_end(job.desc)
        pre = 4 + (-last) % 4
        x_i, x_q, _ = sc.frame(job.desc, pre, 0, sat=10, snr_db=5.0)
        cut = pre + last - 8
        if text == "tag jump":
            beats = verify.capture(earliest - pre, x_i, x_q, tags=[(cut // 4, earliest + 0x1000)])
        else:
            beats = verify.capture(earliest - pre, x_i[:cut], x_q[:cut])
        sc.add(beats)
        out = sc.resolve(job)
        assert out.status == fd.ST_SAMPLE_GAP and out.bound
        sc.note("%s 8 samples before the end of the span" % text)
        sc.flush()
        sc.expect_record(job)
        seed += 0x10
        tag += 1
        follow_up(sc, base, earliest + 0x10000, tag, seed)
        seed += 0x10
        tag += 1
    sc.read(fd.A_CNT_FRAMES, len(bound_cases) + len(late_cases) + 1 + len(bound_cases) + 4)


def follow_up(sc, base, earliest, tag, seed):
    """A job after an error that must run bit-exact."""
    job = sc.push_job(dict(base, EARLIEST=earliest & verify.TS_MASK, TAG=tag, SEED=seed))
    x_i, x_q, _ = sc.frame(job.desc, 5, 3, snr_db=5.0)
    sc.add(verify.capture(earliest - 5, x_i, x_q))
    out = sc.resolve(job)
    assert out.status == fd.ST_OK
    sc.flush()
    sc.expect_record(job)
    sc.write(fd.A_IRQ_STATUS, 0x1F)


@scenario("short_capture")
def _short_capture(sc):
    """Captures that end before the span are dropped and the job stays armed;
    the stream is stalled until a job is armed."""
    sc.setup()
    sc.set_gaps("random")
    desc = verify_desc(WINDOW=512, SEG_LEN0=512, FP_SHIFT=auto_fp_shift(512), EARLIEST=0x7000,
                       TAG=0x7001, MET_EN=1, MET_ADDR=MET_BASE)
    sc.note("a capture offered before any job is armed is stalled")
    noise = sc.rng.integers(-128, 128, (2, 400))
    sc.add(verify.capture(0x7000 - 2000, noise[0], noise[1]))
    sc.flush()
    sc.tready_low(3000)
    sc.read(fd.A_CNT_FRAMES, 0)

    sc.note("then it and a capture ending one sample before EARLIEST are dropped")
    job = sc.push_job(desc)
    noise = sc.rng.integers(-128, 128, (2, 256))
    sc.add(verify.capture(0x7000 - 256, noise[0], noise[1]))
    sc.add(verify.orphan_beats(sc.rng, 3))
    x_i, x_q, _ = sc.frame(job.desc, 11, 6, snr_db=3.0)
    sc.add(verify.capture(0x7000 - 11, x_i, x_q))
    out = sc.resolve(job)
    assert out.status == fd.ST_OK
    sc.flush()
    sc.expect_record(job)
    sc.read(fd.A_CNT_FRAMES, 1)
    sc.write(fd.A_IRQ_STATUS, 0x1F)

    sc.note("a capture ending before EARLIEST across the wrap")
    earliest = 40
    job = sc.push_job(dict(desc, EARLIEST=earliest, TAG=0x7002, SEED=0x2000))
    noise = sc.rng.integers(-128, 128, (2, 600))
    sc.add(verify.capture((1 << 48) - 700, noise[0], noise[1]))
    x_i, x_q, _ = sc.frame(job.desc, 90, 0, snr_db=3.0)
    sc.add(verify.capture(earliest - 90, x_i, x_q))
    out = sc.resolve(job)
    assert out.status == fd.ST_OK
    sc.flush()
    sc.expect_record(job)
    sc.read(fd.A_CNT_FRAMES, 2)
    sc.write(fd.A_IRQ_STATUS, 0x1F)

    sc.note("a capture whose TLAST beat ends exactly at the span's last sample")
    earliest = 0x9000
    job = sc.push_job(dict(desc, EARLIEST=earliest, TAG=0x7003, SEED=0x3000))
    last = verify.span_end(job.desc)
    pre = (-(last + 1)) % 4 + 4
    x_i, x_q, _ = sc.frame(job.desc, pre, 0, snr_db=3.0)
    assert len(x_i) % 4 == 0
    sc.add(verify.capture(earliest - pre, x_i, x_q))
    out = sc.resolve(job)
    assert out.status == fd.ST_OK and sc.beats[out.end_beat].last
    sc.flush()
    sc.expect_record(job)
    sc.read(fd.A_CNT_FRAMES, 3)


@scenario("armed_between")
def _armed_between(sc):
    """Two captures back to back; the second job is armed only after the first
    capture has ended, and the second capture waits for it."""
    sc.setup()
    sc.set_gaps("full")
    first = verify_desc(WINDOW=256, SEG_LEN0=256, FP_SHIFT=auto_fp_shift(256), EARLIEST=0x9000,
                        TAG=0x9001)
    job = sc.push_job(first)
    x_i, x_q, _ = sc.frame(job.desc, 4, 40, snr_db=5.0)
    sc.add(verify.capture(0x9000 - 4, x_i, x_q))
    out = sc.resolve(job)
    assert out.status == fd.ST_OK
    second = dict(first, EARLIEST=0x9000 + len(x_i) + 100, TAG=0x9002, SEED=0x2000, MET_EN=1,
                  MET_ADDR=MET_BASE)
    x2_i, x2_q, _ = sc.frame(second, 16, 8, snr_db=0.0)
    sc.flush()
    sc.expect_record(job)
    sc.write(fd.A_IRQ_STATUS, 0x1F)
    sc.note("second capture offered with no job armed")
    sc.add(verify.capture(second["EARLIEST"] - 16, x2_i, x2_q))
    sc.flush()
    sc.tready_low(2000)
    job2 = sc.push_job(second)
    out = sc.resolve(job2)
    assert out.status == fd.ST_OK
    sc.expect_record(job2)
    sc.read(fd.A_CNT_FRAMES, 2)


def streaming_desc(spacing, window, base_high, pulses, ppm, tag):
    drift, _ = channel.ppm_fields(ppm)
    nseg = -(-pulses // 4096) - 1
    lengths = [pulses // (nseg + 1)] * (nseg + 1) + [64] * (3 - nseg)
    pre_offset = 24
    place_lag = window - 64 + pre_offset if base_high else pre_offset
    return verify_desc(SPACING=spacing, NSEG=nseg, WINDOW=window, DRIFT=drift,
                       SEG_LEN0=lengths[0], SEG_LEN1=lengths[1], SEG_LEN2=lengths[2],
                       SEG_LEN3=lengths[3], FP_SHIFT=auto_fp_shift(pulses),
                       PLACE_LAG=place_lag, PRE_OFFSET=pre_offset, TAG=tag,
                       MET_EN=1, MET_ADDR=MET_BASE, EARLIEST=0x1000000 + tag)


@scenario("full_rate")
def _full_rate(sc):
    """16,384 pulses at one beat every two cycles with TREADY checked over the
    span, at the worst latency configuration, with AXI backpressure."""
    sc.setup()
    sc.memory_mode(aw_ready=40, w_ready=60, b_delay=12)
    sc.set_gaps("full")
    ppm = -40.0
    desc = streaming_desc(0, 512, True, 16384, ppm, 0x1234)
    kwargs = {"snr_db": 0.0, "ppm": ppm, "path_lag": desc["PLACE_LAG"] - 7.5}
    sc.tuned(desc, **kwargs)
    sc.simple_job(desc, kwargs, pre=6, tail=30, repeats=3, latency=True, no_stall=True)


# Latency sweep: spacing, window, base at the top of the window, pulses
SWEEP = (
    (0, 512, True, 16384),
    (0, 512, False, 16384),
    (0, 256, True, 4096),
    (1, 1024, True, 4096),
    (1, 512, True, 4096),
    (2, 1024, True, 4096),
    (2, 256, False, 1024),
)


@scenario("latency_sweep")
def _latency_sweep(sc):
    """Verdict latency over spacings, windows and bases at full rate, with the span check
    on at its most tested lags."""
    from . import span_vectors
    span_vectors.confine_taps(sc)
    sc.setup()
    sc.set_gaps("full")
    for k, (spacing, window, high, pulses) in enumerate(SWEEP):
        ppm = -40.0
        desc = streaming_desc(spacing, window, high, pulses, ppm, 0x2000 + k)
        desc["SEED"] = 0x1000 * (k + 1)
        span_vectors.worst_span(desc, sc.taps, verify_build=True)
        path = float(desc["PLACE_LAG"] - 8)
        kwargs = {"snr_db": 0.0, "ppm": ppm, "path_lag": path}
        sc.tuned(desc, **kwargs)
        sc.note("sweep %d: spacing %d chips, W %d, base %d, %d pulses" % (
            k, 4 << spacing, window, desc["PLACE_LAG"] - desc["PRE_OFFSET"], pulses))
        sc.simple_job(desc, kwargs, pre=2, tail=12, latency=True, no_stall=True)


@scenario("long_gaps")
def _long_gaps(sc):
    """Four segments with gaps up to the largest GAP field at the drift limits, at full rate."""
    sc.setup()
    sc.set_gaps("full")
    cases = ((0, (65535, 1, 40000), 40.0), (2, (0, 65535, 3), -40.0))
    for k, (spacing, gaps, ppm) in enumerate(cases):
        drift, _ = channel.ppm_fields(ppm)
        desc = verify_desc(SPACING=spacing, NSEG=3, WINDOW=256, SEG_LEN0=64, SEG_LEN1=100,
                           SEG_LEN2=64, SEG_LEN3=80, GAP0=gaps[0], GAP1=gaps[1], GAP2=gaps[2],
                           DRIFT=drift, FP_SHIFT=2, EARLIEST=0x800000 + 0x200000 * k,
                           TAG=0x3300 + k, SEED=0x1000 * (k + 1), MET_EN=1, MET_ADDR=MET_BASE)
        kwargs = {"snr_db": 5.0, "ppm": ppm, "path_lag": 90.0}
        sc.tuned(desc, **kwargs)
        sc.simple_job(desc, kwargs, pre=5, tail=7, latency=True, no_stall=True)


@scenario("bresp_error")
def _bresp_error(sc):
    """SLVERR on the metrics block, then on a record, with backpressure."""
    sc.setup()
    sc.set_gaps("random")
    dma_err = 1 << fd.IRQ_DMA_ERR
    sc.note("SLVERR on every data burst of the metrics block")
    sc.memory_mode(aw_ready=70, w_ready=70, b_delay=4, err_lo=MET_BASE,
                   err_hi=MET_BASE + 8 * 128)
    desc = verify_desc(WINDOW=512, SEG_LEN0=256, FP_SHIFT=auto_fp_shift(256), EARLIEST=0x70000,
                       TAG=0x0B01, MET_EN=1, MET_ADDR=MET_BASE)
    job = sc.push_job(desc)
    x_i, x_q, _ = sc.frame(job.desc, 6, 2, snr_db=5.0)
    sc.add(verify.capture(0x70000 - 6, x_i, x_q))
    sc.resolve(job)
    sc.flush()
    slot = sc.records % RING_SIZE
    sc.records += 1
    sc.wait_count(fd.A_CNT_RECORDS, sc.records)
    sc.wait_write(MET_BASE + 8 * 128)
    words = [(RING_BASE + 64 * slot + 8 * k, beat, MASK64, vectors.KIND_EXACT)
             for k, beat in enumerate(fd.pack_record(job.record))]
    words += sc.block_words(MET_BASE, job.metrics, job.seq, error=True)
    sc.expect(words)
    sc.read(fd.A_IRQ_STATUS, dma_err, dma_err)
    sc.read(fd.A_DMA_ERR, job.seq | 1 << 16 | 2 << 17, 0x7FFFF)
    sc.write(fd.A_IRQ_STATUS, 0x1F)
    sc.read(fd.A_IRQ_STATUS, 0, dma_err)
    sc.read(fd.A_DMA_ERR, 0)

    sc.note("SLVERR on the next record; the ring index still advances")
    record_addr = RING_BASE + 64 * (sc.records % RING_SIZE)
    sc.memory_mode(aw_ready=70, w_ready=70, b_delay=4, err_lo=record_addr,
                   err_hi=record_addr + 64)
    second = dict(desc, EARLIEST=0x90000, TAG=0x0B02, SEED=0x2000, MET_EN=0)
    job = sc.push_job(second)
    x_i, x_q, _ = sc.frame(job.desc, 6, 2, snr_db=5.0)
    sc.add(verify.capture(0x90000 - 6, x_i, x_q))
    sc.resolve(job)
    sc.flush()
    sc.records += 1
    sc.wait_count(fd.A_RING_WR, sc.records)
    sc.wait_write(record_addr + 56)
    sc.expect([(record_addr + 8 * k, beat, MASK64, vectors.KIND_EXACT)
               for k, beat in enumerate(fd.pack_record(job.record))])
    sc.read(fd.A_IRQ_STATUS, dma_err, dma_err)
    sc.read(fd.A_DMA_ERR, job.seq | 1 << 16, 0x7FFFF)


@scenario("queued")
def _queued(sc):
    """Four jobs queued at once and four captures back to back at full rate,
    each running past its span so the rest is dropped before the next job."""
    sc.setup()
    sc.set_gaps("full")
    jobs = []
    start = 0x200000
    for k in range(4):
        spacing = (1, 2, 0, 1)[k]
        desc = verify_desc(SPACING=spacing, WINDOW=256 + 128 * k, SEG_LEN0=200 + 100 * k,
                           FP_SHIFT=auto_fp_shift(200 + 100 * k), EARLIEST=start, TAG=0x5100 + k,
                           SEED=0x1000 * (k + 1), MET_EN=k % 2, MET_ADDR=MET_BASE,
                           PLACE_LAG=110 + 40 * k)
        job = sc.push_job(desc)
        assert job.armed
        x_i, x_q, _ = sc.frame(job.desc, 3 + k, 20 + 10 * k, sat=3, snr_db=float(2 * k))
        sc.add(verify.capture(start - 3 - k, x_i, x_q))
        jobs.append(job)
        start += len(x_i) + 64
    sc.read(fd.A_QUEUE, 4, 0x7)
    for job in jobs:
        out = sc.resolve(job)
        assert out.status == fd.ST_OK
    sc.flush()
    for job in jobs:
        sc.expect_record(job)
    sc.read(fd.A_CNT_FRAMES, 4)
    sc.read(fd.A_QUEUE, 4 << 16, 0xFFFF0007)


@scenario("abort")
def _abort(sc):
    """Abort of an armed job with one queued, then of a bound job mid-capture."""
    sc.setup()
    sc.set_gaps("full")
    desc = verify_desc(WINDOW=256, SEG_LEN0=1024, FP_SHIFT=auto_fp_shift(1024),
                       EARLIEST=0xA0000, TAG=0x0A01, SEED=0x40)
    sc.note("abort of an armed job and a queued job")
    jobs = [sc.push_job(desc), sc.push_job(dict(desc, TAG=0x0A02, SEED=0x80))]
    sc.poll(fd.A_STATUS, fd.STATUS_ARMED, fd.STATUS_ARMED)
    sc.write(fd.A_CTRL, 1)
    for job in jobs:
        sc.block.abort(job)
        sc.expect_record(job)
    sc.read(fd.A_CNT_FRAMES, 0)

    sc.note("abort of a bound job in mid-capture")
    sc.set_gaps("random")
    sc.keep("sat_before", fd.A_CNT_SAT)
    running = sc.push_job(dict(desc, TAG=0x0A03, SEED=0x100, EARLIEST=0xB0000))
    x_i, x_q, _ = sc.frame(running.desc, 8, 0, sat=400, snr_db=5.0)
    sc.add(verify.capture(0xB0000 - 8, x_i, x_q))
    sc.model.index = len(sc.beats)
    sc.flush()
    sc.poll(fd.A_STATUS, fd.STATUS_RUNNING, fd.STATUS_RUNNING)
    sc.idle(1000)
    sc.write(fd.A_CTRL, 1)
    running.record = {"SEQ": running.seq, "STATUS": fd.ST_ABORTED, "TAG": running.desc["TAG"],
                      "FRAME_TS": 0xB0000}
    sc.expect_cut_record(running)
    sc.read(fd.A_CNT_FRAMES, 1)

    sc.note("the rest of the aborted capture is dropped and the next job runs")
    sc.write(fd.A_IRQ_STATUS, 0x1F)
    after = dict(desc, TAG=0x0A04, SEED=0x200, SEG_LEN0=256, FP_SHIFT=auto_fp_shift(256),
                 EARLIEST=0xC0000, MET_EN=1, MET_ADDR=MET_BASE)
    sc.simple_job(after, {"snr_db": 5.0})
    sc.read(fd.A_CNT_FRAMES, 2)


@scenario("zeroize_mid_frame")
def _zeroize(sc):
    """Zeroize of another slot, then of the running job's slot, then a fresh key."""
    sc.setup(key_slots=(0, 3))
    sc.set_gaps("random")
    desc = verify_desc(WINDOW=512, SEG_LEN0=2048, FP_SHIFT=auto_fp_shift(2048),
                       EARLIEST=0xD0000, TAG=0x0F01)
    sc.keep("sat_before", fd.A_CNT_SAT)
    job = sc.push_job(desc)
    x_i, x_q, _ = sc.frame(job.desc, 8, 0, sat=800, snr_db=5.0)
    sc.add(verify.capture(0xD0000 - 8, x_i, x_q))
    sc.model.index = len(sc.beats)
    sc.flush()
    sc.poll(fd.A_STATUS, fd.STATUS_RUNNING, fd.STATUS_RUNNING)
    sc.idle(1000)
    sc.write(fd.A_KEY_CMD, (1 << 9) | 3)
    sc.block.keys.zeroize(3)
    sc.poll(fd.A_KEY_STATUS, 0x100FF, 0x00001)
    sc.idle(1000)
    sc.read(fd.A_STATUS, fd.STATUS_RUNNING, fd.STATUS_RUNNING)
    sc.write(fd.A_KEY_CMD, (1 << 9) | 0)
    sc.block.keys.zeroize(0)
    sc.poll(fd.A_KEY_STATUS, 0x100FF, 0)
    job.record = {"SEQ": job.seq, "STATUS": fd.ST_ZEROIZED, "TAG": job.desc["TAG"],
                  "FRAME_TS": 0xD0000}
    sc.expect_cut_record(job)
    sc.write(fd.A_IRQ_STATUS, 0x1F)
    sc.load_key(0)
    sc.simple_job(dict(desc, TAG=0x0F02, SEG_LEN0=512, FP_SHIFT=auto_fp_shift(512),
                       EARLIEST=0xF0000, MET_EN=1, MET_ADDR=MET_BASE), {"snr_db": 5.0})

    sc.note("zeroize of an armed job that has not bound")
    armed = sc.push_job(dict(desc, TAG=0x0F03, SEED=0x8000, EARLIEST=0x110000))
    sc.poll(fd.A_STATUS, fd.STATUS_ARMED, fd.STATUS_ARMED)
    sc.write(fd.A_KEY_CMD, (1 << 9) | 0)
    sc.block.keys.zeroize(0)
    armed.record = {"SEQ": armed.seq, "STATUS": fd.ST_ZEROIZED, "TAG": armed.desc["TAG"]}
    sc.expect_record(armed)
    sc.read(fd.A_CNT_FRAMES, 2)


@scenario("host_candidate")
def _host_candidate(sc):
    """A legitimate frame with the host's candidate on its first path passes,
    with the early-lag span in use, and a frame with no signal is rejected."""
    sc.setup()
    sc.set_gaps("random")
    ppm = 10.0
    drift, _ = channel.ppm_fields(ppm)
    path = 150.0
    single = (np.array([0.0]), np.array([1.0 + 0j]))
    desc = verify_desc(WINDOW=512, SEG_LEN0=1024, FP_SHIFT=auto_fp_shift(1024), DRIFT=drift,
                       PLACE_LAG=int(round(path + 7.5)), PRE_OFFSET=24, EARLY_SPAN=8,
                       EARLIEST=0x120000, TAG=0x1201, MET_EN=1, MET_ADDR=MET_BASE)
    kwargs = {"snr_db": 3.0, "ppm": ppm, "path_lag": path, "profile": single}
    sc.tuned(desc, **kwargs)
    job = sc.simple_job(desc, kwargs)
    if job.record["PASS"] != 1 or job.record["REASON"] != 0:
        raise ValueError("legitimate frame does not pass in the model: reason %x"
                         % job.record["REASON"])

    sc.note("no signal: E at the candidate is noise only and E_FLOOR rejects it")
    quiet = dict(desc, TAG=0x1202, SEED=0x3000, EARLIEST=0x140000, E_FLOOR=4000 * 1024)
    job = sc.simple_job(quiet, {"snr_db": -200.0, "ppm": ppm, "path_lag": path})
    if job.record["PASS"] != 0 or not job.record["REASON"] & 1 << fd.RSN_COHERENCE:
        raise ValueError("frame with no signal is not rejected in the model")

    sc.note("no signal: E_NOISE at or above E at the candidate leaves no signal energy")
    noisy = dict(desc, TAG=0x1204, SEED=0x3800, EARLIEST=0x150000, E_FLOOR=0,
                 E_NOISE=100 * 1024)
    job = sc.simple_job(noisy, {"snr_db": -200.0, "ppm": ppm, "path_lag": path})
    if job.record["PASS"] != 0 or job.record["E_F"] > noisy["E_NOISE"] or \
            not job.record["REASON"] & 1 << fd.RSN_COHERENCE:
        raise ValueError("noise-only frame with E_NOISE is not rejected in the model")

    sc.note("no signal at all: every sample zero, E = 0")
    zero = dict(desc, TAG=0x1203, SEED=0x4000, EARLIEST=0x160000, DC_EN=0)
    job = sc.simple_job(zero, {"snr_db": -200.0, "noise_sigma": 0.0, "dc": (0.0, 0.0),
                               "path_lag": path})
    if job.record["PASS"] != 0 or job.record["E_F"] != 0:
        raise ValueError("all-zero frame is not rejected in the model")


@scenario("attack_variants")
def _attack_variants(sc):
    """Every attack kind and variant, checked at the host's candidate, which the attacker
    moved ahead of the true first path."""
    sc.setup()
    sc.set_gaps("random")
    for k, case in enumerate(vectors.ATTACK_CASES):
        desc = verify_desc(SPACING=case.spacing, WINDOW=case.window, SEG_LEN0=case.pulses,
                           MET_EN=1, MET_ADDR=MET_BASE + 0x1000 * k, SEED=0x90000 * (k + 1),
                           EARLIEST=0x200000 * (k + 1), TAG=0x6200 + k)
        vectors.host_fields(desc, sc.taps)
        if case.pk_log2 is not None:
            desc["PK_LOG2"] = case.pk_log2

        # Take the inline model's first path of the attacked frame as the host's candidate
        kwargs, attack_seed, twin, rec, info = vectors.attack_frame(sc, case, desc, k)
        candidate = info["fp"]["L"]
        desc["PLACE_LAG"] = candidate
        vectors.attack_note(sc, case, desc, kwargs, twin, rec)
        job = sc.simple_job(desc, dict(kwargs, attack_rng=np.random.default_rng(attack_seed)),
                            latency=True)
        sc.note("host candidate %d, verify model verdict %s" % (
            candidate, vectors.verdict_text(job.record)))

        # Confirm that the stream carries the frame that was found, clipped where meant
        energy = int(info["acc"]["E"][candidate - info["base"]])
        if job.record["STATUS"] != fd.ST_OK or job.record["E_F"] != energy:
            raise ValueError("%s: verify record status %d, E %d, %d in the inline model" % (
                case.name(), job.record["STATUS"], job.record.get("E_F", 0), energy))
        if case.clip and job.record["SAT_CNT"] == 0:
            raise ValueError("%s: the attacker does not clip the stream" % case.name())


@scenario("jobs")
def _jobs(sc):
    """INVALID for placement by segment and for EARLY_EN clear, an empty slot,
    then a good job, in order, and SNAP_EN ignored."""
    sc.setup()
    good = verify_desc(WINDOW=256, SEG_LEN0=128, FP_SHIFT=0, TAG=0x0001, SEED=0x200,
                       EARLIEST=0x50000, SNAP_EN=1, SNAP_ADDR=SNAP_BASE)
    for job in (sc.push_job(dict(good, PLACE=1, NSEG=1, TAG=0x0002)),
                sc.push_job(dict(good, EARLY_EN=0, TAG=0x0003)),
                sc.push_job(dict(good, SLOT=5, TAG=0x0004))):
        assert not job.armed
        sc.expect_record(job)
    sc.simple_job(good, {"snr_db": 5.0})
    sc.read(fd.A_CNT_IGNORED, 0)
    sc.read(fd.A_CNT_IN_JOB, 0)
    sc.read(fd.A_CNT_MISSED, 0)
    sc.read(fd.A_CNT_FRAMES, 1)


def after_reset(sc, tag):
    """An access and a tag beat in the first cycle after reset, then a job
    that binds to that capture."""
    sc.reset(5)
    sc.untouched = []
    sc.block = Block(sc.taps, sc.tpl0, sc.tpl1)
    sc.records = 0
    sc.model.index = len(sc.beats)
    sc.flushed = len(sc.beats)
    desc = verify_desc(WINDOW=512, SEG_LEN0=256, FP_SHIFT=auto_fp_shift(256), TAG=tag,
                       EARLIEST=0x20000, MET_EN=1, MET_ADDR=MET_BASE + 0x2000)
    mark = len(sc.lines)
    sc.read(fd.A_ID, fd.ID_VALUE)
    sc.read(fd.A_QUEUE, 0)
    sc.read(fd.A_STATUS, 0)
    sc.read(fd.A_RING_SIZE, 2)
    sc.read(fd.A_MF_COMMIT, 0)
    sc.read(fd.A_KEY_STATUS, 0)
    sc.read(fd.A_CNT_FRAMES, 0)
    sc.tready_low(200)
    sc.memory_mode()
    sc.setup()

    # Put the capture's stream line right after the reset, now that the key is known
    x_i, x_q, _ = sc.frame(desc, 10, 5, snr_db=5.0)
    sc.set_gaps("burst")
    beats = sc.add(verify.capture(0x20000 - 10, x_i, x_q))
    beats[0].gap = 0
    sc.flush()
    sc.lines.insert(mark, sc.lines.pop())
    job = sc.push_job(desc)
    out = sc.resolve(job)
    assert out.status == fd.ST_OK
    sc.expect_record(job)
    sc.read(fd.A_CNT_FRAMES, 1)


@scenario("reset_mid_capture")
def _reset_capture(sc):
    sc.setup()
    sc.set_gaps("random")
    desc = verify_desc(WINDOW=512, SEG_LEN0=1024, FP_SHIFT=auto_fp_shift(1024), TAG=0x0D01,
                       EARLIEST=0x30000)
    job = sc.push_job(desc)
    x_i, x_q, _ = sc.frame(desc, 8, 0, snr_db=5.0)
    sc.add(verify.capture(0x30000 - 8, x_i, x_q))
    sc.flush()
    sc.poll(fd.A_STATUS, fd.STATUS_RUNNING, fd.STATUS_RUNNING)
    sc.idle(2000)
    after_reset(sc, 0x0D02)


@scenario("reset_mid_burst")
def _reset_burst(sc):
    """Reset while the metrics block burst is on the bus."""
    sc.setup()
    sc.memory_mode(aw_ready=50, w_ready=30, b_delay=8)
    sc.set_gaps("full")
    desc = verify_desc(WINDOW=512, SEG_LEN0=512, FP_SHIFT=auto_fp_shift(512), TAG=0x0E01,
                       EARLIEST=0x30000, MET_EN=1, MET_ADDR=MET_BASE)
    job = sc.push_job(desc)
    x_i, x_q, _ = sc.frame(desc, 8, 0, snr_db=5.0)
    sc.add(verify.capture(0x30000 - 8, x_i, x_q))
    sc.resolve(job)
    sc.flush()
    sc.wait_beats(8 + 40)
    after_reset(sc, 0x0E02)


def build(name, seed, outdir):
    sc = VerifyScenario(name, seed, outdir)
    SCENARIOS[name](sc)
    return sc.finish()


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("name", nargs="?")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", default="build/model/verify")
    parser.add_argument("--list", action="store_true")
    args = parser.parse_args(argv)
    if args.list or not args.name:
        print("\n".join(sorted(SCENARIOS)))
        return 0
    path = build(args.name, args.seed, os.path.join(args.out, args.name))
    print("vectors for %s written to %s" % (args.name, os.path.dirname(path)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
