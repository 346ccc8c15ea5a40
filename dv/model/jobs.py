"""Job sequence: queue, key slots, high-water marks and records."""

from . import core
from . import fields as fd

LIMIT = 1 << 128


class KeyStore:
    """Eight write-only slots with high-water marks."""

    def __init__(self):
        self.keys = [None] * 8
        self.mark = [0] * 8

    def commit(self, slot, key):
        self.keys[slot] = key
        self.mark[slot] = 0

    def zeroize(self, slot=None):
        slots = range(8) if slot is None else [slot]
        for index in slots:
            self.keys[index] = None
            self.mark[index] = 0

    def exhausted(self, slot):
        return self.keys[slot] is not None and self.mark[slot] >= LIMIT

    def reserve(self, desc):
        """Key check of a job; reserves its counter range on success."""
        slot = desc["SLOT"]
        if self.keys[slot] is None:
            return False
        npulses = sum(fd.seg_lengths(desc))
        blocks = (npulses + 127) // 128
        seed = desc["SEED"]
        if seed < self.mark[slot] or seed + blocks > LIMIT:
            return False
        self.mark[slot] = seed + blocks
        return True


class Job:
    def __init__(self, seq, desc):
        self.seq = seq
        self.desc = desc
        self.record = None
        self.snapshot = None
        self.metrics = None
        self.info = None


class Block:
    """Register-visible job behaviour of the inline build."""

    def __init__(self, taps, tpl0, tpl1):
        self.keys = KeyStore()
        self.next_seq = 0
        self.taps = list(taps)
        self.tpl0 = list(tpl0)
        self.tpl1 = list(tpl1)
        self.records = []

    def push(self, desc):
        job = Job(self.next_seq, dict(desc))
        self.next_seq = (self.next_seq + 1) & 0xFFFF
        return job

    def start(self, job):
        """Validation and key check; True when the job arms."""
        if not fd.validate(job.desc):
            job.record = {"SEQ": job.seq, "STATUS": fd.ST_INVALID, "TAG": job.desc["TAG"]}
            return False
        if not self.keys.reserve(job.desc):
            job.record = {"SEQ": job.seq, "STATUS": fd.ST_KEY, "TAG": job.desc["TAG"]}
            return False
        return True

    def abort(self, job):
        job.record = {"SEQ": job.seq, "STATUS": fd.ST_ABORTED, "TAG": job.desc["TAG"]}

    def sample_gap(self, job, frame_ts):
        """SAMPLE_GAP record; fields other than the job's identity read zero."""
        job.record = {"SEQ": job.seq, "STATUS": fd.ST_SAMPLE_GAP, "TAG": job.desc["TAG"],
                      "FRAME_TS": frame_ts}

    def run(self, job, x_i, x_q, frame_ts=0, strobes=0):
        key = self.keys.keys[job.desc["SLOT"]]
        rec, snap, met, info = core.run_frame(job.desc, key, self.taps, self.tpl0, self.tpl1,
                                              x_i, x_q, frame_ts, job.seq, strobes)
        job.record, job.snapshot, job.metrics, job.info = rec, snap, met, info
        return job
