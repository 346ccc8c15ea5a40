"""Verify scenarios for record ring admission at the full boundary."""

from . import fields as fd
from . import verify
from .vectors import KIND_EXACT, MASK64, RING_BASE
from .verify_vectors import scenario, verify_desc

# Idle cycles ahead of the beat that holds EARLIEST, so that its offer cycle is
# known before it is offered
BIND_LEAD = 12

# STATUS queue count, ARMED and RUNNING
STATUS_JOBS = 0x1F

# Cycles from the anchor to the push when the release is timed from the push
PUSH_LEAD = 24

# Release offsets: from the record's address handshake and from its write
# response in the ring of three slots, from the write response alone in the
# ring of two, where an earlier release would claim a record not yet written,
# and from the push of the next job. The testbench host takes two register
# writes at least four cycles apart, so the push offsets leave out -3 to 3.
AW_OFFSETS = range(-10, 6)
B_OFFSETS = range(-4, 9)
B_OFFSETS_TWO = range(0, 11)
PUSH_OFFSETS = tuple(range(-8, -3)) + tuple(range(4, 13))

# Jobs queued ahead of the one whose record is awaited
AHEAD = 3


class RingRun:
    """One phase of the sweep on a ring of one size: jobs in order, each with the way
    the host frees the slot for the job after it."""

    def __init__(self, sc, size, modes, staging):
        self.sc = sc
        self.staging = staging
        self.size = size
        self.modes = modes
        self.count = len(modes) + 1
        self.queued = sum(1 for mode in modes if mode[0] != "push") + 1
        self.jobs = []
        self.released = 0
        self.written = 0
        self.first = 0

    # Ring slots and addresses
    def slot(self, index):
        return index % self.size

    def record_addr(self, index):
        return RING_BASE + 64 * self.slot(index)

    def name(self, text, index):
        return "r%d_%s%d" % (self.size, text, index)

    # Jobs
    def push(self, index, timed=None):
        """Queue the capture of job index on the stream, then stage and push the job; a
        timed push is (kept name, reference) and is taken PUSH_LEAD cycles after it."""
        sc = self.sc
        desc = ring_desc(sc)
        pre = (-(verify.span_end(desc) + 1)) % 4 + 4
        if index % 5 == 2:
            sc.add(verify.orphan_beats(sc.rng, 2))
            noise = sc.rng.integers(-100, 100, (2, 64))
            sc.add(verify.capture(desc["EARLIEST"] - 400, noise[0], noise[1]))
        x_i, x_q, _ = sc.frame(desc, pre, 0, snr_db=5.0)
        beats = sc.add(verify.capture(desc["EARLIEST"] - pre, x_i, x_q))
        bind = beats[1 + pre // verify.SAMPLES_PER_BEAT]
        bind.flags |= verify.FLAG_BIND
        bind.gap = BIND_LEAD
        sc.flush()

        job = stage_push(sc, desc, self.staging, timed)
        if not job.armed:
            raise ValueError("ring job %d does not arm" % index)
        out = sc.resolve(job)
        if out.status != fd.ST_OK or out.end_beat != len(sc.beats) - 1:
            raise ValueError("ring job %d: status %s, the span does not end at TLAST" % (
                index, out.status))
        self.jobs.append(job)
        return job

    def release(self, index, timed=None):
        """Free the slot of record index; timed is (kept reference, offset)."""
        value = (index + 1) % self.size
        if index > self.written:
            raise ValueError("release of record %d before it is written" % index)
        self.released = index + 1
        if timed is None:
            self.sc.write(fd.A_RING_RD, value)
        else:
            self.sc.timed_write(self.name("release", index), timed[0], timed[1], fd.A_RING_RD,
                                value)

    def expect(self, index):
        """Wait for record index, compare it in its slot and read RING_WR."""
        sc = self.sc
        job = self.jobs[index]
        sc.records += 1
        sc.wait_count(fd.A_CNT_RECORDS, sc.records)
        addr = self.record_addr(index)
        sc.lines.append("F %s aw %x" % (self.name("aw", index), addr))
        sc.lines.append("F %s b %x" % (self.name("b", index), addr))
        sc.expect([(addr + 8 * k, beat, MASK64, KIND_EXACT)
                   for k, beat in enumerate(fd.pack_record(job.record))])
        sc.read(fd.A_RING_WR, (index + 1) % self.size)
        self.written = index + 1

    def hold(self, index):
        """With the ring full and job index + 1 waiting, the stream stays stalled, no job is
        armed or running and no edge is counted as missed."""
        sc = self.sc
        waiting = len(self.jobs) - index - 1
        sc.note("ring full, %d jobs wait, RING_RD %d" % (waiting, self.slot(self.released)))
        sc.tready_low(600)
        sc.read(fd.A_STATUS, waiting, STATUS_JOBS)
        sc.read(fd.A_QUEUE, waiting, 0x7)
        sc.read(fd.A_RING_RD, self.slot(self.released))
        sc.read(fd.A_CNT_FRAMES, self.first + index + 1)
        sc.read(fd.A_CNT_MISSED, 0)
        sc.read(fd.A_IRQ_STATUS, 0, 1 << fd.IRQ_MISSED)

    def run(self):
        sc = self.sc
        sc.note("ring of %d slots, %d jobs" % (self.size, self.count))
        sc.write(fd.A_RING_SIZE, self.size)
        sc.ring_size = self.size
        sc.ring_start = sc.records
        sc.read(fd.A_RING_WR, 0)
        sc.read(fd.A_RING_RD, 0)
        self.first = sc.records
        for index in range(min(AHEAD, self.queued)):
            self.push(index)

        for index in range(self.count):
            mode = self.modes[index] if index < len(self.modes) else ("last",)
            sc.wait_bind(self.name("bind", index))

            # Free the slot for the next job at the swept cycle of this record
            need = index + 3 - self.size
            if mode[0] in ("aw", "b"):
                if need != self.released + 1:
                    raise ValueError("job %d: no slot to free in mode %s" % (index, mode[0]))
                if index == 0:
                    raise ValueError("no earlier record to time the release from")
                reference = self.name("predict_" + mode[0], index)
                sc.lines.append("F %s sum $%s $%s $%s" % (
                    reference, self.name("bind", index), self.name(mode[0], index - 1),
                    self.name("bind", index - 1)))
                sc.note("record %d, release of record %d at %+d from its %s" % (
                    index, need - 1, mode[1], "address" if mode[0] == "aw" else "response"))
                self.release(need - 1, ("$" + reference, mode[1]))

            self.expect(index)
            if mode[0] in ("aw", "b"):
                sc.lines.append("F %s sum $%s 0 $%s" % (
                    self.name("landed", index), self.name("release", need - 1),
                    self.name(mode[0], index)))
            if mode[0] == "hold":
                self.hold(index)
                self.release(need - 1)
            elif mode[0] == "free" and need > self.released:
                raise ValueError("job %d: the next job has no slot" % (index + 1))

            # Keep the queue fed, or push the next job with its release timed from the push
            if index + AHEAD < self.queued:
                self.push(index + AHEAD)
            if mode[0] == "push":
                self.push_release(index + 1, need - 1, mode[1])

        sc.note("ring of %d slots done" % self.size)
        self.release(self.count - 1)
        sc.read(fd.A_QUEUE, 0, 0x7)
        sc.read(fd.A_CNT_FRAMES, self.first + self.count)

    def push_release(self, index, record, offset):
        """Push job index into a full ring with nothing queued, and free the slot offset
        cycles from the push."""
        sc = self.sc
        sc.note("push of job %d into a full ring, release of record %d at %+d" % (
            index, record, offset))
        sc.read(fd.A_STATUS, 0, STATUS_JOBS)
        anchor = self.name("anchor", index)
        push = self.name("push", index)
        stage_only(sc, ring_desc(sc), self.staging)
        sc.lines.append("F %s now" % anchor)
        if offset < 0:
            self.release(record, ("$" + anchor, PUSH_LEAD + offset))
            self.push(index, (push, "$" + anchor))
        else:
            self.push(index, (push, "$" + anchor))
            self.release(record, ("$" + push, offset))


def ring_desc(sc):
    """Short job for the next sequence number: 64 pulses every 8 samples over 256 lags,
    so that its span is 809 samples."""
    seq = sc.block.next_seq
    return verify_desc(SPACING=0, WINDOW=256, SEG_LEN0=64, DC_LOG2=4, STS_OFFSET=48,
                       FP_SHIFT=0, TAG=0x7800 + seq, SEED=0x100 + 0x10 * seq,
                       EARLIEST=0x100000 + 0x1000 * seq)


def stage_only(sc, desc, staging):
    """Write the descriptor words that differ from the staging registers, as kept in
    staging."""
    words = fd.pack_desc(desc)
    for k, word in enumerate(words):
        if staging.get(k) != word:
            sc.write(fd.A_DESC0 + 4 * k, word)
            staging[k] = word
    return words


def stage_push(sc, desc, staging, timed=None):
    """Push a descriptor through the staging registers, with the push itself taken at
    once or timed as (kept name, reference); returns the job, as the model arms it."""
    sc.note("descriptor tag %04x" % desc["TAG"])
    words = stage_only(sc, desc, staging)
    if timed is None:
        sc.write(fd.A_DESC_PUSH, 0)
    else:
        sc.timed_write(timed[0], timed[1], PUSH_LEAD, fd.A_DESC_PUSH, 0)
    job = sc.block.push(fd.unpack_desc(words))
    job.armed = verify.validate(job.desc) and \
        fd.validate_span(job.desc, True, sc.block.taps) and sc.block.keys.reserve(job.desc)
    return job


def sweep_modes(size):
    """How the slot for each next job is freed, after job 0 and before the last."""
    modes = []
    if size == 3:
        modes.append(("free",))
    modes.append(("hold",))
    if size == 3:
        modes += [("aw", offset) for offset in AW_OFFSETS]
        modes += [("b", offset) for offset in B_OFFSETS]
    else:
        modes += [("b", offset) for offset in B_OFFSETS_TWO]
    modes += [("push", offset) for offset in PUSH_OFFSETS]
    return modes


@scenario("ring_tight")
def _ring_tight(sc):
    """Rings of two and three slots kept full by the host, which frees one slot at a time
    at cycles swept around the previous record's address handshake and write response
    and around the push of the next job. Every record is compared in its slot, RING_WR is
    read after each, the testbench fails a record burst into a slot that RING_RD has not
    released and a high s_axis_tready while the next record has no slot, and a job that
    waits is not armed, counts no missed edge and then runs bit-exact."""
    sc.setup()
    sc.set_gaps("full")
    staging = {}
    for size in (2, 3):
        RingRun(sc, size, sweep_modes(size), staging).run()
    sc.read(fd.A_CNT_MISSED, 0)
    sc.read(fd.A_CNT_IGNORED, 0)
    sc.read(fd.A_CNT_IN_JOB, 0)
    sc.read(fd.A_IRQ_STATUS, 0, 1 << fd.IRQ_MISSED)
