"""Record ring admission at the full boundary"""

import numpy as np

from . import fields as fd
from .vectors import MET_BASE, default_desc, quiet_frame

# Frame-start edge of a job whose timeline is replayed, in cycles after its push
FRAME_DELAY = 48

# Cycles that a queued job is held with the ring full before STATUS is read.
# Once a slot is free, admission, the key check and arming take far less.
HOLD = 400

# Push of the queued job of a release sweep, in cycles after the push of the
# job that fills the ring, while that job still runs
QUEUE_AT = 600

# First timed write of a chain step, in cycles after the REC_WRITTEN rise of
# the last record, late enough for the ignored edge and the staging writes
CHAIN_AT = 900

# Push offsets from the REC_WRITTEN rise of the record that fills the ring,
# across the hand-over of the record and its write response
FILL_OFFSETS = range(-28, 5)

# Release offsets from the BLOCK_DONE rise of the metrics block of the job
# that fills the ring, across the read-out of its metrics, when the next job
# can be admitted on every other count
RELEASE_OFFSETS = range(-40, 9)

# Cycles from the BLOCK_DONE rise to the missed edge of a late release
RELEASE_HOLDS = (0, 200)

# Release minus push in a chain step. The host waits for each write response
# before the next write, so two writes are at least three cycles apart.
CHAIN_OFFSETS = tuple(range(-12, -2)) + tuple(range(3, 15))

# IRQ_STATUS bit and the STATUS fields of queued, armed and running jobs
MISSED = 1 << fd.IRQ_MISSED
STATUS_JOBS = 0x1F

# Key of slot 0, committed again before every replayed job so that it can
# reuse its counter range
REPLAY_KEY = bytes(range(0x30, 0x40))
REPLAY_SEED = 0x40


class Ring:
    """The record ring as the host holds it, and the frame-start edges sent."""

    def __init__(self, sc, size):
        self.sc = sc
        self.size = size
        self.read = 0
        self.tag = 0x6000
        self.seed = 0x1000
        self.edges = {"frames": 0, "ignored": 0, "in_job": 0, "missed": 0}
        sc.note("ring of %d slots" % size)
        sc.write(fd.A_RING_SIZE, size)
        sc.ring_size = size
        sc.ring_start = sc.records
        sc.read(fd.A_RING_WR, 0)
        sc.read(fd.A_RING_RD, 0)

    def written(self):
        """RING_WR after the records counted so far."""
        return (self.sc.records - self.sc.ring_start) % self.size

    def unread(self):
        return (self.written() - self.read) % self.size

    def full(self):
        return (self.written() + 1) % self.size == self.read

    def release(self, ref=None, offset=0):
        """Free the oldest slot, at once or in a cycle set from the push or the kept irq rise."""
        if self.unread() == 0:
            raise ValueError("no record to release")
        self.read = (self.read + 1) % self.size
        if ref is None:
            self.sc.write(fd.A_RING_RD, self.read)
        else:
            self.sc.write_at(ref, offset, fd.A_RING_RD, self.read)

    def next_desc(self, slot=1, **fields):
        """A short job with the next tag, and on slot 1 the next counter range."""
        self.tag += 1
        seed = REPLAY_SEED
        if slot == 1:
            self.seed += 0x10
            seed = self.seed
        return short_desc(self.tag, seed, slot, **fields)

    def settle(self, keep):
        """Release records, or run jobs, until keep records are unread."""
        while self.unread() > keep:
            self.release()
        while self.unread() < keep:
            self.sc.note("job to leave %d records unread" % keep)
            job = take(self.sc, self.sc.stage(self.next_desc()))
            self.sc.write(fd.A_DESC_PUSH, 0)
            run_armed(self.sc, self, job)

    def edge(self, kind):
        """Send one frame-start edge that the specification counts as kind."""
        quiet = np.zeros(64, dtype=np.int64)
        self.sc.start_frame(quiet, quiet, "R", 16)
        self.sc.idle(64)
        self.edges[kind] += 1

    def check_counters(self):
        """Every edge sent, in the counter of its kind."""
        sc = self.sc
        sc.note("%d edges: %d bound, %d ignored, %d in a job, %d missed" % (
            sum(self.edges.values()), self.edges["frames"], self.edges["ignored"],
            self.edges["in_job"], self.edges["missed"]))
        sc.read(fd.A_CNT_FRAMES, self.edges["frames"])
        sc.read(fd.A_CNT_IGNORED, self.edges["ignored"])
        sc.read(fd.A_CNT_IN_JOB, self.edges["in_job"])
        sc.read(fd.A_CNT_MISSED, self.edges["missed"])


def short_desc(tag, seed, slot, **fields):
    """One segment of 64 pulses at spacing 4 and W = 256, so each job is short."""
    return default_desc(SPACING=0, WINDOW=256, SEG_LEN0=64, DC_LOG2=4, STS_OFFSET=64,
                        FP_SHIFT=0, SLOT=slot, TAG=tag, SEED=seed, **fields)


def take(sc, words):
    """The model's job for a push of the staged words."""
    job = sc.block.push(fd.unpack_desc(words))
    if not sc.start(job):
        raise ValueError("tag %04x does not arm" % job.desc["TAG"])
    return job


def check_record(sc, ring, job, index):
    """Record in its slot, the metrics block when the job has one, and RING_WR."""
    slot = sc.next_slot()
    sc.poll(fd.A_CNT_RECORDS, 0xFFFFFFFF, sc.records)
    words = sc.record_words(job, slot)
    if job.desc["MET_EN"]:
        sc.wait_write(job.desc["MET_ADDR"] + 8 * len(job.metrics))
        words += sc.block_words(job.desc["MET_ADDR"], job.metrics, job.seq)
    sc.expect(words, index)
    sc.read(fd.A_RING_WR, (slot + 1) % ring.size)
    ring.edges["frames"] += 1
    ring.edges["in_job"] += job.record.get("STROBES", 0)


def run_armed(sc, ring, job, mark=False):
    """Replay the frame of an admitted job, with one strobe inside its span, and with
    mark keep the REC_WRITTEN rise of its record."""
    sc.poll(fd.A_STATUS, fd.STATUS_ARMED, fd.STATUS_ARMED)
    frame = sc.frame_samples(job.desc, snr_db=5.0)
    sc.block.run(job, frame.x_i, frame.x_q, strobes=1)
    index = sc.start_frame(frame.x_i, frame.x_q, "R", 16, strobes=((120, 1),))
    if mark:
        sc.mark_irq()
    check_record(sc, ring, job, index)


def hold_check(sc, ring, hold=HOLD):
    """With the ring full and one job queued, nothing is armed and an edge is missed."""
    if not ring.full():
        raise ValueError("the ring is not full")
    sc.idle(hold)
    sc.read(fd.A_STATUS, 1, STATUS_JOBS)
    sc.read(fd.A_QUEUE, 1, 0x7)
    sc.read(fd.A_IRQ_STATUS, 0, MISSED)
    ring.edge("missed")
    sc.read(fd.A_CNT_MISSED, ring.edges["missed"])
    sc.read(fd.A_IRQ_STATUS, MISSED, MISSED)
    sc.write(fd.A_IRQ_STATUS, MISSED)
    sc.read(fd.A_STATUS, 1, STATUS_JOBS)


class Replay:
    """A job on slot 0 whose timeline from its push is the same every time."""

    def __init__(self, sc, **fields):
        self.fields = fields
        self.desc = short_desc(0, REPLAY_SEED, 0, **fields)
        sc.load_key(0, REPLAY_KEY)
        frame = quiet_frame(sc, self.desc, snr_db=5.0)
        self.x_i, self.x_q = frame.x_i, frame.x_q

    def push(self, sc, ring):
        """Push the job with the next tag and replay its frame FRAME_DELAY cycles later."""
        desc = ring.next_desc(slot=0, **self.fields)
        sc.load_key(0, REPLAY_KEY)
        sc.forget_trailers(desc)
        sc.write(fd.A_IRQ_STATUS, 0x1F)
        job = take(sc, sc.stage(desc))
        sc.write(fd.A_DESC_PUSH, 0)
        sc.block.run(job, self.x_i, self.x_q)
        index = sc.start_frame(self.x_i, self.x_q, "P", FRAME_DELAY)
        return job, index


def fill_sweep(sc, ring):
    """A job fills the ring while the next job is pushed at a swept cycle around the
    REC_WRITTEN rise of its record, from well before it to after it. The next job must
    wait unarmed, its edge is missed, and it runs once a slot is released."""
    sc.write(fd.A_IRQ_ENABLE, 1 << fd.IRQ_REC_WRITTEN)
    replay = Replay(sc)
    for point in ["reference", "queued"] + list(FILL_OFFSETS):
        ring.settle(ring.size - 2)
        if point == "reference":
            sc.note("fill: next job pushed after REC_WRITTEN, which is kept")
        elif point == "queued":
            sc.note("fill: next job queued while the first runs")
        else:
            sc.note("fill: next job pushed %+d cycles from REC_WRITTEN" % point)
        first, index = replay.push(sc, ring)
        words = sc.stage(ring.next_desc())
        if point == "reference":
            sc.mark_irq()
            sc.write(fd.A_DESC_PUSH, 0)
        elif point == "queued":
            sc.write(fd.A_DESC_PUSH, 0)
        else:
            sc.write_at("H", point, fd.A_DESC_PUSH, 0)
        queued = take(sc, words)
        check_record(sc, ring, first, index)
        hold_check(sc, ring)
        ring.release()
        run_armed(sc, ring, queued)
        ring.check_counters()


def release_sweep(sc, ring):
    """A job with a metrics block fills the ring while the next job is queued, and a
    slot is released at a swept cycle around the BLOCK_DONE rise of its metrics, when
    the next job can be admitted on every other count. A late release leaves time for
    a missed edge."""
    sc.write(fd.A_IRQ_ENABLE, 1 << fd.IRQ_BLOCK_DONE)
    replay = Replay(sc, MET_EN=1, MET_ADDR=MET_BASE)
    points = [("reference", 0)] + [("timed", offset) for offset in RELEASE_OFFSETS]
    points += [("late", hold) for hold in RELEASE_HOLDS]
    for kind, value in points:
        ring.settle(ring.size - 2)
        if kind == "reference":
            sc.note("release: after BLOCK_DONE, which is kept")
        elif kind == "late":
            sc.note("release: %d cycles after BLOCK_DONE and a missed edge" % value)
        else:
            sc.note("release: %+d cycles from BLOCK_DONE" % value)
        first, index = replay.push(sc, ring)
        words = sc.stage(ring.next_desc())
        sc.write_at("P", QUEUE_AT, fd.A_DESC_PUSH, 0)
        queued = take(sc, words)

        # Release the oldest slot, which the first record has filled by then
        if kind == "timed":
            if ring.unread() + 1 != ring.size - 1:
                raise ValueError("the first record does not fill the ring")
            ring.read = (ring.read + 1) % ring.size
            sc.write_at("H", value, fd.A_RING_RD, ring.read)
            check_record(sc, ring, first, index)
        else:
            sc.mark_irq()
            check_record(sc, ring, first, index)
            if kind == "late":
                hold_check(sc, ring, value)
            ring.release()
        run_armed(sc, ring, queued)
        ring.check_counters()


def chain_sweep(sc, ring):
    """Jobs one after another with the ring full and nothing queued between them. Each
    time an edge is ignored, then the next job is pushed and the oldest slot released,
    in either order, at a swept distance."""
    sc.write(fd.A_IRQ_ENABLE, 1 << fd.IRQ_REC_WRITTEN)
    sc.note("chain: first job")
    ring.settle(ring.size - 2)
    sc.write(fd.A_IRQ_STATUS, 0x1F)
    job = take(sc, sc.stage(ring.next_desc()))
    sc.write(fd.A_DESC_PUSH, 0)
    run_armed(sc, ring, job, mark=True)
    for distance in CHAIN_OFFSETS:
        sc.note("chain: release %+d cycles from the push" % distance)
        if not ring.full():
            raise ValueError("the ring is not full")
        sc.read(fd.A_STATUS, 0, STATUS_JOBS)
        ring.edge("ignored")
        sc.read(fd.A_CNT_IGNORED, ring.edges["ignored"])
        sc.read(fd.A_IRQ_STATUS, 0, MISSED)
        words = sc.stage(ring.next_desc())
        if distance > 0:
            sc.write_at("H", CHAIN_AT, fd.A_DESC_PUSH, 0)
            ring.release("P", distance)
        else:
            ring.release("H", CHAIN_AT)
            sc.write_at("H", CHAIN_AT - distance, fd.A_DESC_PUSH, 0)
        job = take(sc, words)
        sc.write(fd.A_IRQ_STATUS, 0x1F)
        sc.idle(4)
        run_armed(sc, ring, job, mark=True)
        ring.check_counters()


def ring_tight(sc, size):
    """Every sweep on a ring of size slots, then the edge counters."""
    sc.setup(key_slots=(1,))
    ring = Ring(sc, size)
    fill_sweep(sc, ring)
    release_sweep(sc, ring)
    chain_sweep(sc, ring)
    ring.check_counters()
