"""Top-level test vectors: register program, ADC files and expected memory."""

import argparse
import os
import sys

import numpy as np

from . import channel, core
from . import fields as fd
from .jobs import Block

RING_BASE = 0x10000
RING_SIZE = 64
SNAP_BASE = 0x40000
MET_BASE = 0x80000
LATENCY_LIMIT = 2048
POLL_TIMEOUT = 200000
CONFIG_VALUE = (1024 << 16) | (128 << 8)
MASK64 = (1 << 64) - 1

# Expected word kinds, patched by the testbench from its own time base
KIND_EXACT = 0
KIND_FRAME_TS = 1
KIND_TS_Q6 = 2


def default_desc(**overrides):
    """A legitimate-frame descriptor with the default thresholds."""
    desc = {name: 0 for name in fd.DESC_FIELDS}
    desc.update({
        "SPACING": 1, "NSEG": 0, "SLOT": 0, "PLACE": 0, "DC_EN": 1, "DC_LOG2": 8,
        "MF_SHIFT": 5, "FP_SHIFT": 4, "NF_LOG2": 6, "WINDOW": 512, "STS_OFFSET": 512,
        "SEG_LEN0": 1024, "SEG_LEN1": 64, "SEG_LEN2": 64, "SEG_LEN3": 64,
        "TAG": 0x5A00, "DRIFT": 0, "NCO_INC": 0, "NCO_PHASE0": 0,
        "SEED": 0x1000, "EARLIEST": 0,
        "THR_FACTOR": 0xC0, "SB_SPAN": 15, "THR_MIN": 64,
        "PLACE_LAG": 100, "PRE_OFFSET": 24, "EARLY_SPAN": 4,
        "OVR_THR": 350, "OVR_MAX": 16,
        "COH_THR": 1, "PHA_TOL": 0, "PHA_MIN": 4,
        "E_FLOOR": 0,
        "DISP_HI": 0xC0, "DISP_LO": 0x00, "DISP_MAX": 8, "EARLY_THR": 0xFF,
        "SNAP_ADDR": 0, "MET_ADDR": 0,
    })
    desc.update(overrides)
    return desc


def auto_fp_shift(npulses):
    """CIR shift that keeps a strong path clear of the lag amplitude clamp."""
    return max(0, int(np.ceil(np.log2(npulses))) - 6)


class Scenario:
    """Builds one testbench program and its files."""

    def __init__(self, name, seed, outdir):
        self.name = name
        self.rng = np.random.default_rng(seed)
        self.outdir = outdir
        os.makedirs(outdir, exist_ok=True)
        self.lines = []
        self.frames = 0
        self.records = 0
        self.taps = channel.mf_taps()
        self.tpl0, self.tpl1 = channel.fit_templates()
        self.block = Block(self.taps, self.tpl0, self.tpl1)
        self.expect_count = 0

    # Program primitives
    def note(self, text):
        self.lines.append("# " + text)

    def write(self, addr, data, resp=0, strobe=0xF):
        self.lines.append("W %03x %08x %d %x" % (addr, data & 0xFFFFFFFF, resp, strobe))

    def read(self, addr, data, mask=0xFFFFFFFF, resp=0):
        self.lines.append("R %03x %08x %08x %d" % (addr, data & mask, mask, resp))

    def poll(self, addr, mask, value, timeout=POLL_TIMEOUT):
        self.lines.append("P %03x %08x %08x %d" % (addr, mask, value, timeout))

    def idle(self, cycles):
        self.lines.append("D %d" % cycles)

    def memory_mode(self, aw_ready=100, w_ready=100, b_delay=0, err_lo=0, err_hi=0):
        """Ready percentages, largest B delay and an error address range."""
        self.lines.append("B %d %d %d %x %x" % (aw_ready, w_ready, b_delay, err_lo, err_hi))

    def wait_beats(self, count):
        self.lines.append("K %d" % count)

    def reset(self, cycles):
        self.lines.append("X %d" % cycles)

    def wait_write(self, addr, timeout=POLL_TIMEOUT):
        self.lines.append("T %x %d" % (addr, timeout))

    def latency(self, frame, sample, limit=LATENCY_LIMIT):
        self.lines.append("L %d %d %d" % (frame, sample, limit))

    # Block setup
    def setup(self, key_slots=(0,)):
        self.note("identity and ring")
        self.read(fd.A_ID, fd.ID_VALUE)
        self.read(fd.A_CONFIG, CONFIG_VALUE)
        self.write(fd.A_RING_BASE_LO, RING_BASE)
        self.write(fd.A_RING_BASE_HI, 0)
        self.write(fd.A_RING_SIZE, RING_SIZE)
        self.note("matched filter taps and fit templates")
        for k, tap in enumerate(self.taps):
            self.write(fd.A_MF_TAP0 + 4 * k, tap & 0xFF)
        self.write(fd.A_MF_COMMIT, 1)
        for k in range(8):
            self.write(fd.A_FP_TPL0 + 4 * k, self.tpl0[k] & 0xFF)
            self.write(fd.A_FP_TPL1 + 4 * k, self.tpl1[k] & 0xFF)
        self.write(fd.A_FP_COMMIT, 1)
        self.write(fd.A_IRQ_ENABLE, 1 << fd.IRQ_VERDICT)
        for slot in key_slots:
            self.load_key(slot)

    def load_key(self, slot):
        key = bytes(self.rng.integers(0, 256, 16, dtype=np.uint8))
        self.note("key slot %d" % slot)
        for k in range(4):
            self.write(fd.A_KEY_STAGE0 + 4 * k, int.from_bytes(key[4 * k:4 * k + 4], "big"))
        self.write(fd.A_KEY_CMD, (1 << 8) | slot)
        self.poll(fd.A_KEY_STATUS, 1 << 16, 0)
        self.block.keys.commit(slot, key)
        return key

    def push(self, desc):
        words = fd.pack_desc(desc)
        self.note("descriptor tag %04x" % desc["TAG"])
        for k, word in enumerate(words):
            self.write(fd.A_DESC0 + 4 * k, word)
        self.write(fd.A_DESC_PUSH, 0)
        return self.block.push(fd.unpack_desc(words))

    def frame_samples(self, desc, **kwargs):
        key = self.block.keys.keys[desc["SLOT"]]
        return channel.Frame(desc, key, self.rng, **kwargs)

    def adc_file(self, x_i, x_q, valid=None, strobes=()):
        """Write one ADC replay file, one cycle a line, with extra strobes as (cycle, length)."""
        path = os.path.join(self.outdir, "adc_%d.hex" % self.frames)
        n = len(x_i) + (len(x_i) & 1)
        pad_i = np.zeros(n, dtype=np.int64)
        pad_q = np.zeros(n, dtype=np.int64)
        pad_i[:len(x_i)] = x_i
        pad_q[:len(x_q)] = x_q
        if valid is None:
            valid = np.ones(n // 2, dtype=np.int64)
        strobe = np.zeros(n // 2, dtype=np.int64)
        strobe[0] = 1
        for start, length in strobes:
            strobe[start:start + length] = 1
        with open(path, "w") as out:
            for c in range(n // 2):
                out.write("%x %x %02x %02x %02x %02x\n" % (
                    valid[c], strobe[c], pad_i[2 * c] & 0xFF, pad_q[2 * c] & 0xFF,
                    pad_i[2 * c + 1] & 0xFF, pad_q[2 * c + 1] & 0xFF))
        return os.path.basename(path)

    def start_frame(self, x_i, x_q, mode="R", when=16, valid=None, strobes=()):
        name = self.adc_file(x_i, x_q, valid, strobes)
        self.lines.append("F %s %d %s" % (mode, when, name))
        index = self.frames
        self.frames += 1
        return index

    def expect(self, words, frame=-1):
        """Expected memory words as (addr, data, mask, kind)."""
        path = os.path.join(self.outdir, "exp_%d.txt" % self.expect_count)
        self.expect_count += 1
        with open(path, "w") as out:
            for addr, data, mask, kind in words:
                out.write("%x %016x %016x %d %d\n" % (addr, data & MASK64, mask & MASK64, kind,
                                                    frame))
        self.lines.append("C %s" % os.path.basename(path))

    def record_words(self, job, slot, frame_bound=True, masked_beats=()):
        beats = fd.pack_record(job.record)
        addr = RING_BASE + 64 * slot
        words = []
        for k, beat in enumerate(beats):
            kind = KIND_EXACT
            mask = MASK64
            if frame_bound and k == 1:
                kind = KIND_FRAME_TS
            if frame_bound and k == 2 and job.record.get("STATUS") == fd.ST_OK:
                kind = KIND_TS_Q6
            if k in masked_beats:
                mask = 0
            words.append((addr + 8 * k, beat, mask, kind))
        return words

    def block_words(self, base, data, seq, error=False):
        words = [(base + 8 * k, value, MASK64, KIND_EXACT) for k, value in enumerate(data)]
        words.append((base + 8 * len(data), fd.trailer(seq, error, len(data)), MASK64, KIND_EXACT))
        return words

    def run_job(self, desc, frame_kwargs, latency=False, delay=16, snap_error=False,
                mode="R", strobes=(), irq=None):
        """Push, arm, replay one frame and check its record and blocks."""
        job = self.push(desc)
        if not self.block.start(job):
            raise ValueError("job does not arm")
        frame = self.frame_samples(job.desc, **frame_kwargs)
        self.block.run(job, frame.x_i, frame.x_q, frame_ts=0, strobes=len(strobes))
        self.poll(fd.A_STATUS, fd.STATUS_ARMED, fd.STATUS_ARMED)
        index = self.start_frame(frame.x_i, frame.x_q, mode, delay, strobes=strobes)
        if latency:
            self.latency(index, int(job.info["pos"][-1]))
        slot = self.records % RING_SIZE
        self.records += 1
        self.poll(fd.A_CNT_RECORDS, 0xFFFFFFFF, self.records)
        words = self.record_words(job, slot)
        if job.desc["SNAP_EN"]:
            trailer_addr = job.desc["SNAP_ADDR"] + 8 * job.desc["WINDOW"]
            self.wait_write(trailer_addr)
            words += self.block_words(job.desc["SNAP_ADDR"], job.snapshot, job.seq, snap_error)
        if job.desc["MET_EN"]:
            trailer_addr = job.desc["MET_ADDR"] + 8 * 128
            self.wait_write(trailer_addr)
            words += self.block_words(job.desc["MET_ADDR"], job.metrics, job.seq)
        self.expect(words, index)
        if irq is not None:
            self.read(fd.A_IRQ_STATUS, irq[0], irq[1])
        if snap_error:
            self.read(fd.A_DMA_ERR, job.seq | 1 << 16 | 1 << 17, 0x7FFFF)
        self.write(fd.A_IRQ_STATUS, 0x1F)
        return job, frame

    def finish(self):
        self.lines.append("Z")
        path = os.path.join(self.outdir, "prog.txt")
        with open(path, "w") as out:
            out.write("\n".join(self.lines) + "\n")
        return path


def main_path(sc, window, npulses, snr_db, ppm, snap=False, backpressure=False):
    drift, _ = channel.ppm_fields(ppm)
    desc = default_desc(WINDOW=window, SEG_LEN0=npulses, FP_SHIFT=auto_fp_shift(npulses),
                        DRIFT=drift, TAG=0x1000 + window)
    probe = sc.frame_samples(desc, snr_db=snr_db, ppm=ppm)
    inc, phase = channel.nco_fields(probe)
    desc.update({"NCO_INC": inc, "NCO_PHASE0": phase})
    if snap:
        desc.update({"SNAP_EN": 1, "MET_EN": 1, "SNAP_ADDR": SNAP_BASE, "MET_ADDR": MET_BASE})
    if backpressure:
        sc.memory_mode(aw_ready=40, w_ready=60, b_delay=12)
    return sc.run_job(desc, {"snr_db": snr_db, "ppm": ppm}, latency=True)


SCENARIOS = {}


def scenario(name):
    def register(func):
        SCENARIOS[name] = func
        return func
    return register


for _window in (512, 1024):
    for _pulses in (1024, 4096):
        for _label, _snr in (("clean", 10.0), ("noisy", -10.0)):
            def _make(sc, w=_window, n=_pulses, s=_snr):
                sc.setup()
                main_path(sc, w, n, s, ppm=12.5)
            SCENARIOS["s8_w%d_n%d_%s" % (_window, _pulses, _label)] = _make


@scenario("snap_w1024_bp")
def _snap(sc):
    sc.setup()
    main_path(sc, 1024, 1024, 0.0, ppm=-40.0, snap=True, backpressure=True)


@scenario("bresp_error")
def _bresp(sc):
    sc.setup()
    sc.memory_mode(aw_ready=70, w_ready=70, b_delay=4, err_lo=SNAP_BASE, err_hi=SNAP_BASE + 0x800)
    drift, _ = channel.ppm_fields(5.0)
    desc = default_desc(WINDOW=512, SEG_LEN0=256, FP_SHIFT=auto_fp_shift(256), DRIFT=drift,
                        SNAP_EN=1, MET_EN=1, SNAP_ADDR=SNAP_BASE, MET_ADDR=MET_BASE)
    dma_err = 1 << fd.IRQ_DMA_ERR
    sc.run_job(desc, {"snr_db": 5.0, "ppm": 5.0}, snap_error=True, irq=(dma_err, dma_err))
    sc.read(fd.A_IRQ_STATUS, 0, dma_err)
    sc.read(fd.A_DMA_ERR, 0)


@scenario("place_seg4_gaps")
def _place(sc):
    """Previous-segment placement over four segments at +40 ppm, with a slip at a gap."""
    sc.setup()
    ppm = 40.0
    drift, _ = channel.ppm_fields(ppm)
    desc = default_desc(WINDOW=1024, NSEG=3, PLACE=1, SEG_LEN0=256, SEG_LEN1=512, SEG_LEN2=128,
                        SEG_LEN3=256, GAP0=0, GAP1=512, DRIFT=drift,
                        FP_SHIFT=auto_fp_shift(1152), MET_EN=1, MET_ADDR=MET_BASE)
    first = 256 + 512 + 128
    before = (core.pulse_positions(dict(desc, GAP2=0))[0][first - 1] << 30) + \
        int(core.pulse_positions(dict(desc, GAP2=0))[1][first - 1])
    rate = (1 << 30) + drift
    for gap in range(1, 20000):
        after = before + (16 + 2 * gap) * rate
        if ((after + (1 << 29)) >> 30) - ((before + (1 << 29)) >> 30) != 16 + 2 * gap:
            break
    else:
        raise ValueError("no gap gives a slip")
    desc["GAP2"] = gap
    steps = np.diff(core.pulse_positions(desc)[0])
    assert steps[first - 1] != 16 + 2 * gap
    sc.note("slip at the third gap with GAP2 = %d" % gap)
    probe = sc.frame_samples(desc, snr_db=0.0, ppm=ppm)
    inc, phase = channel.nco_fields(probe)
    desc.update({"NCO_INC": inc, "NCO_PHASE0": phase})
    sc.run_job(desc, {"snr_db": 0.0, "ppm": ppm, "path_lag": 300.0})


@scenario("zeroize_mid_frame")
def _zeroize(sc):
    """Zeroize of another slot, then of the running job's slot, then a fresh key."""
    sc.setup(key_slots=(0, 3))
    desc = default_desc(WINDOW=512, SEG_LEN0=2048, FP_SHIFT=auto_fp_shift(2048), TAG=0x0F01)
    job = sc.push(desc)
    sc.block.start(job)
    frame = sc.frame_samples(job.desc, snr_db=5.0)
    sc.poll(fd.A_STATUS, fd.STATUS_ARMED, fd.STATUS_ARMED)
    sc.start_frame(frame.x_i, frame.x_q, "R", 16)
    sc.idle(2000)
    sc.write(fd.A_KEY_CMD, (1 << 9) | 3)
    sc.block.keys.zeroize(3)
    sc.poll(fd.A_KEY_STATUS, 0x100FF, 0x00001)
    sc.idle(2000)
    sc.write(fd.A_KEY_CMD, (1 << 9) | 0)
    sc.block.keys.zeroize(0)
    sc.poll(fd.A_KEY_STATUS, 0x100FF, 0)
    job.record = {"SEQ": job.seq, "STATUS": fd.ST_ZEROIZED, "TAG": job.desc["TAG"]}
    slot = sc.records % RING_SIZE
    sc.records += 1
    sc.poll(fd.A_CNT_RECORDS, 0xFFFFFFFF, sc.records)
    sc.expect(sc.record_words(job, slot, frame_bound=False, masked_beats=range(1, 8)))
    sc.idle(20000)
    sc.write(fd.A_IRQ_STATUS, 0x1F)
    sc.load_key(0)
    sc.run_job(dict(desc, TAG=0x0F02, SEG_LEN0=512, FP_SHIFT=auto_fp_shift(512)),
               {"snr_db": 5.0})


@scenario("attack_clip")
def _attack(sc):
    sc.setup()
    desc = default_desc(WINDOW=512, SEG_LEN0=1024, FP_SHIFT=auto_fp_shift(1024),
                        MET_EN=1, MET_ADDR=MET_BASE)
    sc.run_job(desc, {"snr_db": 5.0, "attack": "cicada", "attack_db": 20.0})


@scenario("zero_floor")
def _zero_floor(sc):
    """Noise-free frame whose floor lags hold exactly zero, so THR_MIN sets the threshold."""
    sc.setup()
    desc = default_desc(SPACING=2, WINDOW=256, SEG_LEN0=128, FP_SHIFT=2, DC_EN=0, NF_LOG2=3,
                        MF_SHIFT=2,
                        STS_OFFSET=64, THR_MIN=1000, PLACE_LAG=120, SNAP_EN=1,
                        SNAP_ADDR=SNAP_BASE)
    single = (np.array([0.0]), np.array([1.0 + 0j]))
    key = sc.block.keys.keys[0]
    for lag in range(100, 132):
        frame = channel.Frame(desc, key, np.random.default_rng(lag), noise_sigma=0.0,
                              dc=(0.0, 0.0), amplitude=20.0, profile=single, path_lag=lag)
        rec = core.run_frame(desc, key, sc.taps, sc.tpl0, sc.tpl1, frame.x_i, frame.x_q)[0]
        if rec["FLOOR"] == 0 and rec["STATUS"] == fd.ST_OK:
            break
    else:
        raise ValueError("no path lag gives an all-zero floor")
    sc.run_job(desc, {"noise_sigma": 0.0, "dc": (0.0, 0.0), "amplitude": 20.0,
                      "profile": single, "path_lag": lag})


@scenario("spacing4_seg64")
def _spacing4(sc):
    sc.setup()
    desc = default_desc(SPACING=0, WINDOW=512, SEG_LEN0=64, FP_SHIFT=0, MET_EN=1,
                        MET_ADDR=MET_BASE)
    sc.run_job(desc, {"snr_db": 5.0})


@scenario("jobs")
def _jobs(sc):
    """INVALID, KEY, high-water refusal and a good job, in order."""
    sc.setup(key_slots=(0,))
    good = default_desc(WINDOW=256, SEG_LEN0=128, FP_SHIFT=0, TAG=0x0001, SEED=0x200)
    records = []
    bad = sc.push(dict(good, WINDOW=200, TAG=0x0002))
    sc.block.start(bad)
    records.append(bad)
    empty = sc.push(dict(good, SLOT=5, TAG=0x0003))
    sc.block.start(empty)
    records.append(empty)
    for job in records:
        slot = sc.records % RING_SIZE
        sc.records += 1
        sc.poll(fd.A_CNT_RECORDS, 0xFFFFFFFF, sc.records)
        sc.expect(sc.record_words(job, slot, frame_bound=False))
    job, _ = sc.run_job(good, {"snr_db": 5.0})
    reuse = sc.push(dict(good, TAG=0x0004, SEED=0x200))
    sc.block.start(reuse)
    slot = sc.records % RING_SIZE
    sc.records += 1
    sc.poll(fd.A_CNT_RECORDS, 0xFFFFFFFF, sc.records)
    sc.expect(sc.record_words(reuse, slot, frame_bound=False))
    sc.read(fd.A_QUEUE, sc.block.next_seq << 16, 0xFFFF0007)


@scenario("abort_armed")
def _abort(sc):
    """Abort of an armed job and one queued job, then a job on the same slot."""
    sc.setup()
    first = default_desc(WINDOW=256, SEG_LEN0=128, FP_SHIFT=0, TAG=0x0A01, SEED=0x40)
    jobs = [sc.push(first), sc.push(dict(first, TAG=0x0A02, SEED=0x80))]
    sc.block.start(jobs[0])
    sc.poll(fd.A_STATUS, fd.STATUS_ARMED, fd.STATUS_ARMED)
    sc.write(fd.A_CTRL, 1)
    for job in jobs:
        sc.block.abort(job)
        slot = sc.records % RING_SIZE
        sc.records += 1
        sc.poll(fd.A_CNT_RECORDS, 0xFFFFFFFF, sc.records)
        sc.expect(sc.record_words(job, slot, frame_bound=False))
    sc.run_job(dict(first, TAG=0x0A03, SEED=0x100), {"snr_db": 5.0})


@scenario("sample_gap")
def _gap(sc):
    """adc_valid low inside the span; only SEQ, STATUS and TAG are compared."""
    sc.setup()
    desc = default_desc(WINDOW=256, SEG_LEN0=128, FP_SHIFT=0, TAG=0x0C01)
    job = sc.push(desc)
    sc.block.start(job)
    frame = sc.frame_samples(job.desc, snr_db=5.0)
    valid = np.ones((len(frame.x_i) + 1) // 2, dtype=np.int64)
    valid[len(valid) // 2] = 0
    sc.poll(fd.A_STATUS, fd.STATUS_ARMED, fd.STATUS_ARMED)
    sc.start_frame(frame.x_i, frame.x_q, "R", 16, valid)
    sc.block.sample_gap(job, 0)
    slot = sc.records % RING_SIZE
    sc.records += 1
    sc.poll(fd.A_CNT_RECORDS, 0xFFFFFFFF, sc.records)
    sc.expect(sc.record_words(job, slot, frame_bound=False, masked_beats=range(1, 8)))
    sc.run_job(dict(desc, TAG=0x0C02, SEED=desc["SEED"] + 1), {"snr_db": 5.0})


@scenario("edges_and_errors")
def _edges(sc):
    """Register errors, the counter wrap, EARLIEST and strobes during a job."""
    sc.setup(key_slots=(0, 1))
    sc.note("committed tables wait for the first job")
    sc.poll(fd.A_MF_COMMIT, 0x200, 0, 20000)
    sc.poll(fd.A_FP_COMMIT, 0x200, 0, 20000)
    sc.read(fd.A_MF_COMMIT, 0x110, 0x3FF)
    sc.read(fd.A_FP_COMMIT, 0x110, 0x3FF)
    sc.write(fd.A_MF_TAP0, 0x11, resp=2)
    sc.write(fd.A_FP_TPL0, 0x11, resp=2)
    sc.write(fd.A_MF_COMMIT, 1, resp=2)
    sc.read(fd.A_MF_TAP0, sc.taps[0] & 0xFF, 0xFF)
    sc.note("register errors")
    sc.write(fd.A_ID, 0, resp=2)
    sc.write(0xFFC, 0, resp=2)
    sc.read(0xFFC, 0, mask=0, resp=2)
    sc.write(fd.A_IRQ_ENABLE, 0x1F, resp=2, strobe=0x3)
    sc.read(fd.A_IRQ_ENABLE, 1 << fd.IRQ_VERDICT)
    sc.write(fd.A_RING_RD, RING_SIZE, resp=2)
    sc.read(fd.A_KEY_STAGE0, 0)

    sc.note("counter range at the top of the counter space")
    top = (1 << 128) - 1
    edge = default_desc(WINDOW=256, SEG_LEN0=256, FP_SHIFT=0, SLOT=1, SEED=top, TAG=0x0B01)
    wrap = sc.push(edge)
    sc.block.start(wrap)
    slot = sc.records % RING_SIZE
    sc.records += 1
    sc.poll(fd.A_CNT_RECORDS, 0xFFFFFFFF, sc.records)
    sc.expect(sc.record_words(wrap, slot, frame_bound=False))
    last = dict(edge, SEG_LEN0=128, TAG=0x0B02)
    sc.run_job(last, {"snr_db": 5.0})
    sc.read(fd.A_KEY_STATUS, 0x0203, 0x1FFFF)
    sc.read(fd.A_MF_COMMIT, 0x011, 0x3FF)

    sc.note("an edge before EARLIEST is ignored, later strobes are counted")
    start = 60000
    desc = default_desc(WINDOW=256, SEG_LEN0=256, FP_SHIFT=0, TAG=0x0B03, EARLY_EN=1,
                        EARLIEST=2 * start)
    ignored = np.zeros(16, dtype=np.int64)
    sc.read(fd.A_CNT_IGNORED, 0)
    sc.start_frame(ignored, ignored, "A", start - 100)
    sc.run_job(desc, {"snr_db": 5.0}, mode="A", delay=start, strobes=((100, 1), (300, 3)))
    sc.read(fd.A_CNT_IGNORED, 1)
    sc.read(fd.A_CNT_IN_JOB, 2)


@scenario("random40")
def _random40(sc):
    """Forty frames with random configurations, channels and attacks."""
    sc.setup()
    rng = sc.rng
    for k in range(40):
        spacing = int(rng.integers(0, 3))
        chips = 4 << spacing
        nseg = int(rng.integers(0, 4))
        lengths = [int(rng.integers(64, 385)) for _ in range(4)]
        window = 128 * int(rng.integers(2, min(8, chips) + 1))
        ppm = float(rng.uniform(-40, 40))
        drift, _ = channel.ppm_fields(ppm)
        dc_log2 = int(rng.integers(4, 11))
        path = float(rng.uniform(80, min(window - 120, 400)))
        place_lag = int(np.clip(round(path + 7.5) + int(rng.integers(-8, 9)), 24, window - 40))
        npulses = sum(lengths[:nseg + 1])
        desc = default_desc(
            SPACING=spacing, NSEG=nseg, WINDOW=window, DRIFT=drift, TAG=0x4000 + k,
            SEG_LEN0=lengths[0], SEG_LEN1=lengths[1], SEG_LEN2=lengths[2], SEG_LEN3=lengths[3],
            GAP0=int(rng.integers(0, 300)), GAP1=int(rng.integers(0, 300)),
            GAP2=int(rng.integers(0, 300)), DC_EN=int(rng.integers(0, 2)), DC_LOG2=dc_log2,
            STS_OFFSET=(1 << dc_log2) + 16 + int(rng.integers(0, 200)),
            MF_SHIFT=int(rng.integers(4, 7)), FP_SHIFT=auto_fp_shift(npulses),
            NF_LOG2=int(rng.integers(3, 7)), PLACE=int(nseg > 0 and rng.random() < 0.5),
            PLACE_LAG=place_lag, SEED=0x10000 * (k + 1),
            SNAP_EN=int(rng.random() < 0.3), MET_EN=int(rng.random() < 0.3),
            SNAP_ADDR=SNAP_BASE + 0x3000 * k + 8 * int(rng.integers(0, 512)),
            MET_ADDR=MET_BASE + 0x1000 * k + 8 * int(rng.integers(0, 512)))
        frame_kwargs = {"snr_db": float(rng.uniform(-10, 10)), "ppm": ppm, "path_lag": path}
        if rng.random() < 0.25:
            frame_kwargs.update({"attack": str(rng.choice(["cicada", "edlc"])),
                                 "attack_db": float(rng.uniform(-10, 20))})
        probe = sc.frame_samples(desc, **frame_kwargs)
        inc, phase = channel.nco_fields(probe)
        desc.update({"NCO_INC": inc, "NCO_PHASE0": phase})
        sc.note("random frame %d" % k)
        sc.run_job(desc, frame_kwargs)


@scenario("s16_w1024_short")
def _s16_short(sc):
    """Spacing 16, one 123-pulse segment, W = 1,024, checked lags at 365."""
    sc.setup()
    ppm = 32.22
    drift, _ = channel.ppm_fields(ppm)
    desc = default_desc(SPACING=2, WINDOW=1024, SEG_LEN0=123, STS_OFFSET=241, DRIFT=drift,
                        DC_EN=0, MF_SHIFT=6, FP_SHIFT=1, NF_LOG2=4, PLACE_LAG=389, TAG=0x1600)
    sc.run_job(desc, {"snr_db": 3.0, "ppm": ppm, "path_lag": 380.0})


@scenario("reset_mid_frame")
def _reset_frame(sc):
    """Reset mid-frame, then an access and a frame edge in the first cycle after it."""
    sc.setup()
    desc = default_desc(WINDOW=512, SEG_LEN0=1024, FP_SHIFT=auto_fp_shift(1024), TAG=0x0D01)
    job = sc.push(desc)
    sc.block.start(job)
    frame = sc.frame_samples(job.desc, snr_db=5.0)
    sc.poll(fd.A_STATUS, fd.STATUS_ARMED, fd.STATUS_ARMED)
    sc.start_frame(frame.x_i, frame.x_q, "R", 16)
    sc.idle(4000)
    after_reset(sc, 0x0D02)


@scenario("reset_mid_burst")
def _reset_burst(sc):
    """Reset while the snapshot burst is on the bus."""
    sc.setup()
    sc.memory_mode(aw_ready=50, w_ready=30, b_delay=8)
    desc = default_desc(WINDOW=1024, SEG_LEN0=512, FP_SHIFT=auto_fp_shift(512), TAG=0x0E01,
                        SNAP_EN=1, SNAP_ADDR=SNAP_BASE)
    job = sc.push(desc)
    sc.block.start(job)
    frame = sc.frame_samples(job.desc, snr_db=5.0)
    sc.poll(fd.A_STATUS, fd.STATUS_ARMED, fd.STATUS_ARMED)
    sc.start_frame(frame.x_i, frame.x_q, "R", 16)
    sc.wait_beats(8 + 20)
    after_reset(sc, 0x0E02)


def after_reset(sc, tag):
    sc.reset(5)
    sc.block = Block(sc.taps, sc.tpl0, sc.tpl1)
    sc.records = 0
    edge = np.zeros(64, dtype=np.int64)
    sc.start_frame(edge, edge, "A", 0)
    sc.read(fd.A_ID, fd.ID_VALUE)
    sc.read(fd.A_QUEUE, 0)
    sc.read(fd.A_RING_SIZE, 2)
    sc.read(fd.A_MF_COMMIT, 0)
    sc.read(fd.A_KEY_STATUS, 0)
    sc.read(fd.A_CNT_IGNORED, 1)
    sc.memory_mode()
    sc.setup()
    sc.run_job(default_desc(WINDOW=512, SEG_LEN0=256, FP_SHIFT=auto_fp_shift(256), TAG=tag),
               {"snr_db": 5.0})


def build(name, seed, outdir):
    sc = Scenario(name, seed, outdir)
    SCENARIOS[name](sc)
    return sc.finish()


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("name", nargs="?")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", default="build/model/vectors")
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
