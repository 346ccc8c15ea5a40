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


def metrics_lengths(desc):
    """Data beats that a metrics block of this job can have: 128, and with the span
    tests on, 128 more for each tested lag and the first-path energy."""
    lengths = [128]
    if desc.get("SPAN_EN"):
        lengths.append(128 + desc["PRE_SPAN"] + desc["CHK_SPAN"] + 2)
    return lengths


def auto_fp_shift(npulses):
    """CIR shift that keeps a strong path clear of the 18-bit lag amplitude clamp."""
    return max(0, int(np.ceil(np.log2(npulses))) - 8)


class Scenario:
    """Builds one testbench program and its files."""

    def __init__(self, name, seed, outdir):
        self.name = name
        self.seed = seed
        self.rng = np.random.default_rng(seed)
        self.outdir = outdir
        os.makedirs(outdir, exist_ok=True)
        labels = os.path.join(outdir, "labels.txt")
        if os.path.exists(labels):
            os.remove(labels)
        self.lines = []
        self.frames = 0
        self.records = 0
        self.taps = channel.mf_taps()
        self.tpl0, self.tpl1 = channel.fit_templates()
        self.block = Block(self.taps, self.tpl0, self.tpl1)
        self.expect_count = 0
        self.irq_pending = False
        self.ring_size = RING_SIZE
        self.ring_start = 0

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

    def irq_level(self, level):
        self.lines.append("I %d" % level)

    def keep(self, name, addr, lsb=0, width=32):
        """Read a register field into a value named for later checks."""
        self.lines.append("V %s %03x %d %d" % (name, addr, lsb, width))

    def keep_word(self, name, addr, lsb=0, width=64):
        """Take a field of a memory word into a named value."""
        self.lines.append("M %s %x %d %d" % (name, addr, lsb, width))

    def check(self, left, op, right, add=0, when="-"):
        """Check a named value (eq, le or ge) against a value or number plus add, only
        when the condition holds: "-", "$name" (not zero) or "!$name" (zero)."""
        self.lines.append("Q %s %s %s %s %s" % (left, op, right, add, when))

    def timed_write(self, name, reference, offset, addr, data, resp=0):
        """Write with address and data offered together in the cycle reference + offset,
        keeping the cycle in which it was taken as name."""
        self.lines.append("A %s %s %d %03x %08x %d" % (name, reference, offset, addr,
                                                     data & 0xFFFFFFFF, resp))

    def mark_irq(self, timeout=POLL_TIMEOUT):
        """Wait for irq to rise and keep that cycle, counted from the last push."""
        self.lines.append("H %d" % timeout)

    def write_at(self, ref, offset, addr, data, resp=0):
        """Write taken in the cycle offset after the last push (ref P) or after the
        cycle of the kept irq rise, counted from the last push (ref H)."""
        self.lines.append("Y %s %d %03x %08x %d" % (ref, offset, addr, data & 0xFFFFFFFF, resp))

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

    def load_key(self, slot, key=None):
        """Commit a key, drawn at random unless given. A commit clears the slot's
        high-water mark, so a job can reuse SEED under a known key and replay a frame
        with the same polarities."""
        if key is None:
            key = bytes(self.rng.integers(0, 256, 16, dtype=np.uint8))
        self.note("key slot %d" % slot)
        for k in range(4):
            self.write(fd.A_KEY_STAGE0 + 4 * k, int.from_bytes(key[4 * k:4 * k + 4], "big"))
        self.write(fd.A_KEY_CMD, (1 << 8) | slot)
        self.poll(fd.A_KEY_STATUS, 1 << 16, 0)
        self.block.keys.commit(slot, key)
        return key

    def stage(self, desc):
        """Write the staging registers and return the words that a push will take."""
        words = fd.pack_desc(desc)
        self.note("descriptor tag %04x" % desc["TAG"])
        for k, word in enumerate(words):
            self.write(fd.A_DESC0 + 4 * k, word)
        return words

    def push(self, desc):
        words = self.stage(desc)
        self.write(fd.A_DESC_PUSH, 0)
        return self.block.push(fd.unpack_desc(words))

    def frame_samples(self, desc, **kwargs):
        """Draw a frame; true_drift times the pulses at a DRIFT other than the job's, and
        attack_seed gives the attacker a generator of its own."""
        key = self.block.keys.keys[desc["SLOT"]]
        drift = kwargs.pop("true_drift", None)
        if drift is not None:
            desc = dict(desc, DRIFT=drift)
        seed = kwargs.pop("attack_seed", None)
        if seed is not None:
            kwargs["attack_rng"] = np.random.default_rng(seed)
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

    def expect_file(self, words, frame=-1):
        """Write expected memory words as (addr, data, mask, kind) to a file of their own."""
        self.irq_pending = True
        path = os.path.join(self.outdir, "exp_%d.txt" % self.expect_count)
        self.expect_count += 1
        with open(path, "w") as out:
            for addr, data, mask, kind in words:
                out.write("%x %016x %016x %d %d\n" % (addr, data & MASK64, mask & MASK64, kind,
                                                    frame))
        return os.path.basename(path)

    def expect(self, words, frame=-1, when=None):
        """Expected memory words as (addr, data, mask, kind), compared only when the
        condition holds if one is given."""
        name = self.expect_file(words, frame)
        if when is None:
            self.lines.append("C %s" % name)
        else:
            self.lines.append("C %s %s" % (name, when))

    def expect_either(self, first, second, frame=-1, lead=None):
        """Two sets of expected words, of which memory must match one whole. With lead,
        only the second may match when the last timed write came lead cycles or more
        ahead of the irq rise that mark_irq kept."""
        line = "O %s %s" % (self.expect_file(first, frame), self.expect_file(second, frame))
        if lead is not None:
            line += " %d" % lead
        self.lines.append(line)

    def record_words(self, job, slot, frame_bound=True):
        beats = fd.pack_record(job.record)
        addr = RING_BASE + 64 * slot
        words = []
        for k, beat in enumerate(beats):
            kind = KIND_EXACT
            if frame_bound and k == 1:
                kind = KIND_FRAME_TS
            if frame_bound and k == 2 and job.record.get("STATUS") == fd.ST_OK:
                kind = KIND_TS_Q6
            words.append((addr + 8 * k, beat, MASK64, kind))
        return words

    def block_words(self, base, data, seq, error=False):
        words = [(base + 8 * k, value, MASK64, KIND_EXACT) for k, value in enumerate(data)]
        words.append((base + 8 * len(data), fd.trailer(seq, error, len(data)), MASK64, KIND_EXACT))
        return words

    def label(self, index, desc, info=None, record=None):
        """Name a frame's configuration for the latency summary."""
        text = ("spacing %d W %d segments %d place %d snap %d met %d pulses %d "
                "search-back %d floor 2^%d" % (
                    4 << desc["SPACING"], desc["WINDOW"], desc["NSEG"] + 1, desc["PLACE"],
                    desc["SNAP_EN"], desc["MET_EN"], sum(fd.seg_lengths(desc)),
                    desc["SB_SPAN"], desc["NF_LOG2"]))
        if info is not None:
            text += " base %d" % info["base"]
        if desc.get("SPAN_EN"):
            text += " span D %d PRE_SPAN %d CHK_SPAN %d" % (
                desc["ALIAS_DEPTH"], desc["PRE_SPAN"], desc["CHK_SPAN"])
            if record is not None:
                ran = record.get("STATUS") == fd.ST_OK and \
                    not record["REASON"] >> fd.RSN_OUTSIDE & 1
                text += " ran" if ran else " not run"
        with open(os.path.join(self.outdir, "labels.txt"), "a") as out:
            out.write("%d %s\n" % (index, text))

    def run_job(self, desc, frame_kwargs, latency=True, delay=16, snap_error=False,
                mode="R", strobes=(), irq=None, met_error=False, pin=None, record_error=False):
        """Push, arm, replay one frame and check its record, blocks and verdict latency."""
        # Clear interrupts left by records written outside this helper, so that
        # irq is low at the last pulse and the latency can be measured.
        if latency and self.irq_pending:
            self.write(fd.A_IRQ_STATUS, 0x1F)
        self.forget_trailers(desc)
        job = self.push(desc)
        if not self.start(job):
            raise ValueError("job does not arm")
        return self.play(job, frame_kwargs, latency, delay, snap_error, mode, strobes, irq,
                         met_error, pin, record_error)

    def play(self, job, frame_kwargs, latency=True, delay=16, snap_error=False, mode="R",
             strobes=(), irq=None, met_error=False, pin=None, record_error=False):
        """Replay the frame of an armed job and check its record and blocks."""
        frame = self.frame_samples(job.desc, **frame_kwargs)
        self.block.run(job, frame.x_i, frame.x_q, frame_ts=0, strobes=len(strobes))
        self.poll(fd.A_STATUS, fd.STATUS_ARMED, fd.STATUS_ARMED)
        index = self.start_frame(frame.x_i, frame.x_q, mode, delay, strobes=strobes)
        self.label(index, job.desc, job.info)
        if latency:
            self.latency(index, int(job.info["pos"][-1]))
        slot = self.next_slot()
        self.poll(fd.A_CNT_RECORDS, 0xFFFFFFFF, self.records, POLL_TIMEOUT + len(frame.x_i) // 2)
        words = self.record_words(job, slot)
        if job.desc["SNAP_EN"]:
            trailer_addr = job.desc["SNAP_ADDR"] + 8 * job.desc["WINDOW"]
            self.wait_write(trailer_addr)
            words += self.block_words(job.desc["SNAP_ADDR"], job.snapshot, job.seq, snap_error)
        if job.desc["MET_EN"]:
            trailer_addr = job.desc["MET_ADDR"] + 8 * len(job.metrics)
            self.wait_write(trailer_addr)
            words += self.block_words(job.desc["MET_ADDR"], job.metrics, job.seq, met_error)
        self.expect(words, index)
        if irq is not None:
            # Give the last response its three cycles to reach IRQ_STATUS
            self.idle(3)
            self.read(fd.A_IRQ_STATUS, irq[0], irq[1])
        if pin is not None:
            self.irq_level(pin)
        if snap_error:
            self.read(fd.A_DMA_ERR, job.seq | 1 << 16 | 1 << 17, 0x7FFFF)
        if met_error:
            self.read(fd.A_DMA_ERR, job.seq | 1 << 16 | 2 << 17, 0x7FFFF)
        if record_error:
            self.read(fd.A_DMA_ERR, job.seq | 1 << 16, 0x7FFFF)
        self.write(fd.A_IRQ_STATUS, 0x1F)
        self.irq_pending = False
        if pin is not None:
            self.idle(4)
            self.irq_level(0)
        return job, frame

    def forget_trailers(self, desc):
        """Drop old write responses at this job's trailer addresses before it starts.

        A scenario may reuse block addresses, and the response of an earlier
        job's trailer would otherwise end the wait for this one at once.
        """
        if desc["SNAP_EN"]:
            self.lines.append("N %x" % (desc["SNAP_ADDR"] + 8 * desc["WINDOW"]))
        if desc["MET_EN"]:
            for beats in metrics_lengths(desc):
                self.lines.append("N %x" % (desc["MET_ADDR"] + 8 * beats))

    def start(self, job):
        """Validation against the committed MF taps, then the model's own checks."""
        if not fd.validate(job.desc, taps=self.block.taps):
            job.record = {"SEQ": job.seq, "STATUS": fd.ST_INVALID, "TAG": job.desc["TAG"]}
            return False
        return self.block.start(job)

    def release_ring(self):
        """Move RING_RD up to RING_WR, so a long run never fills the record ring."""
        self.write(fd.A_RING_RD, (self.records - self.ring_start) % self.ring_size)

    def next_slot(self):
        """Ring slot of the next record; counts the record for CNT_RECORDS."""
        slot = (self.records - self.ring_start) % self.ring_size
        self.records += 1
        return slot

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
    sc.start(job)
    frame = quiet_frame(sc, job.desc, snr_db=5.0)
    sc.poll(fd.A_STATUS, fd.STATUS_ARMED, fd.STATUS_ARMED)
    index = sc.start_frame(frame.x_i, frame.x_q, "R", 16)
    sc.idle(2000)
    sc.write(fd.A_KEY_CMD, (1 << 9) | 3)
    sc.block.keys.zeroize(3)
    sc.poll(fd.A_KEY_STATUS, 0x100FF, 0x00001)
    sc.idle(2000)
    sc.write(fd.A_KEY_CMD, (1 << 9) | 0)
    sc.block.keys.zeroize(0)
    sc.poll(fd.A_KEY_STATUS, 0x100FF, 0)

    # The job has bound, so its record carries FRAME_TS, and SAT_CNT is zero on a quiet frame
    job.record = {"SEQ": job.seq, "STATUS": fd.ST_ZEROIZED, "TAG": job.desc["TAG"],
                  "FRAME_TS": 0}
    slot = sc.records % RING_SIZE
    sc.records += 1
    sc.poll(fd.A_CNT_RECORDS, 0xFFFFFFFF, sc.records)
    sc.expect(sc.record_words(job, slot), index)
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
    sc.start(bad)
    records.append(bad)
    empty = sc.push(dict(good, SLOT=5, TAG=0x0003))
    sc.start(empty)
    records.append(empty)
    for job in records:
        slot = sc.records % RING_SIZE
        sc.records += 1
        sc.poll(fd.A_CNT_RECORDS, 0xFFFFFFFF, sc.records)
        sc.expect(sc.record_words(job, slot, frame_bound=False))
    job, _ = sc.run_job(good, {"snr_db": 5.0})
    reuse = sc.push(dict(good, TAG=0x0004, SEED=0x200))
    sc.start(reuse)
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
    sc.start(jobs[0])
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
    """adc_valid low inside the span of a frame with no saturated sample."""
    sc.setup()
    desc = default_desc(WINDOW=256, SEG_LEN0=128, FP_SHIFT=0, TAG=0x0C01)
    job = sc.push(desc)
    sc.start(job)
    frame = quiet_frame(sc, job.desc, snr_db=5.0)
    valid = np.ones((len(frame.x_i) + 1) // 2, dtype=np.int64)
    valid[len(valid) // 2] = 0
    sc.poll(fd.A_STATUS, fd.STATUS_ARMED, fd.STATUS_ARMED)
    index = sc.start_frame(frame.x_i, frame.x_q, "R", 16, valid)
    sc.block.sample_gap(job, 0)
    slot = sc.records % RING_SIZE
    sc.records += 1
    sc.poll(fd.A_CNT_RECORDS, 0xFFFFFFFF, sc.records)
    sc.expect(sc.record_words(job, slot), index)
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
    sc.start(wrap)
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
    """Forty frames with random configurations, channels and attacks, and the span check
    on in most of them."""
    from . import span_vectors
    span_vectors.confine_taps(sc)
    sc.setup()
    rng = sc.rng
    span_rng = np.random.default_rng([sc.seed, 0x5BA4])
    saturated = 0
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
            NF_LOG2=int(rng.integers(3, 7)), PK_LOG2=k % 8,
            PLACE=int(nseg > 0 and rng.random() < 0.5),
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

        # Draw the span fields from a generator of their own, so the jobs stay as they were
        mode = span_vectors.draw_span(span_rng, desc, sc.taps)
        sc.note("random frame %d, span check %s" % (k, mode))
        job, _ = sc.run_job(desc, frame_kwargs)
        sc.note("model %s" % span_vectors.reason_text(job.record))
        saturated += job.record["SAT_CNT"]
    sc.read(fd.A_CNT_FRAMES, 40)
    sc.read(fd.A_CNT_SAT, saturated)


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
    sc.start(job)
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
    sc.start(job)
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


def offset_desc(sc, ppm, **fields):
    """Descriptor at a clock offset, with the snapshot and metrics blocks on."""
    drift, inc = channel.ppm_fields(ppm)
    desc = default_desc(DRIFT=drift, NCO_INC=inc, NCO_PHASE0=int(sc.rng.integers(0, 1 << 32)),
                        SNAP_EN=1, MET_EN=1, SNAP_ADDR=SNAP_BASE, MET_ADDR=MET_BASE)
    desc.update(fields)
    desc["FP_SHIFT"] = auto_fp_shift(sum(fd.seg_lengths(desc)))
    return desc


def slip_gap(desc, index, start=1):
    """Smallest gap from start after segment index + 1 across which the position slips."""
    lengths = fd.seg_lengths(desc)
    first = sum(lengths[:index + 1])
    name = "GAP%d" % index
    pos, resid, _ = core.pulse_positions(dict(desc, **{name: 0}))
    before = (int(pos[first - 1]) << 30) + int(resid[first - 1])
    rate = (1 << 30) + desc["DRIFT"]
    spacing = fd.spacing_samples(desc)
    for gap in range(start, 1 << 16):
        after = before + (spacing + 2 * gap) * rate
        if ((after + (1 << 29)) >> 30) - ((before + (1 << 29)) >> 30) != spacing + 2 * gap:
            return gap
    raise ValueError("no gap after segment %d gives a slip" % (index + 1))


def confirm_slip(sc, desc, index):
    """Check with the model that the step across gap index is a slip."""
    lengths = fd.seg_lengths(desc)
    first = sum(lengths[:index + 1])
    pos = core.pulse_positions(desc)[0]
    nominal = fd.spacing_samples(desc) + 2 * desc["GAP%d" % index]
    step = int(pos[first] - pos[first - 1])
    if step == nominal:
        raise ValueError("no slip at gap %d" % index)
    drift = int(pos[-1] - pos[0]) - (len(pos) - 1) * fd.spacing_samples(desc) - \
        2 * sum(desc["GAP%d" % k] for k in range(len(lengths) - 1))
    sc.note("slip of %+d at GAP%d = %d, total drift %+d samples" % (step - nominal, index,
                                                                   desc["GAP%d" % index], drift))


# Run the longest STS at both offset limits, with a slip at one gap
for _chips, _window in ((4, 512), (8, 1024), (16, 1024)):
    for _sign, _label in ((1, "pos"), (-1, "neg")):
        def _make_long(sc, chips=_chips, window=_window, sign=_sign):
            sc.setup()
            sc.memory_mode(aw_ready=60, w_ready=60, b_delay=8)
            ppm = 40.0 * sign
            spacing = {4: 0, 8: 1, 16: 2}[chips]
            index = (chips // 4 + (sign > 0)) % 3
            desc = offset_desc(sc, ppm, SPACING=spacing, NSEG=3, WINDOW=window,
                               SEG_LEN0=4096, SEG_LEN1=4096, SEG_LEN2=4096, SEG_LEN3=4096,
                               GAP0=40, GAP1=0, GAP2=300, TAG=0x2000 + chips + window)
            desc["GAP%d" % index] = slip_gap(desc, index, 16)
            confirm_slip(sc, desc, index)
            sc.run_job(desc, {"snr_db": -5.0, "ppm": ppm})
        SCENARIOS["long_s%d_w%d_%s" % (_chips, _window, _label)] = _make_long


@scenario("short_s4_w256_nogap")
def _short_nogap(sc):
    """Smallest frame: spacing 4, W = 256, four 64-pulse segments, no gaps, shortest offset."""
    sc.setup()
    desc = offset_desc(sc, -40.0, SPACING=0, NSEG=3, WINDOW=256, SEG_LEN0=64, SEG_LEN1=64,
                       SEG_LEN2=64, SEG_LEN3=64, DC_EN=0, STS_OFFSET=16, PLACE_LAG=110,
                       TAG=0x2101)
    sc.run_job(desc, {"snr_db": 5.0, "ppm": -40.0})


@scenario("short_s4_w256_maxgap")
def _short_maxgap(sc):
    """Spacing 4, W = 256, 64-pulse segments with the longest gaps, placed by segment 1."""
    sc.setup()
    desc = offset_desc(sc, 40.0, SPACING=0, NSEG=3, WINDOW=256, SEG_LEN0=64, SEG_LEN1=64,
                       SEG_LEN2=64, SEG_LEN3=64, GAP0=0xFFFF, GAP1=0xFFFF, GAP2=0xFFFF,
                       DC_LOG2=4, STS_OFFSET=32, PLACE=1, TAG=0x2102)
    confirm_drift(sc, desc)
    sc.run_job(desc, {"snr_db": 8.0, "ppm": 40.0})


def confirm_drift(sc, desc):
    pos = core.pulse_positions(desc)[0]
    lengths = fd.seg_lengths(desc)
    nominal = int(pos[0]) + (len(pos) - 1) * fd.spacing_samples(desc) + \
        2 * sum(desc["GAP%d" % k] for k in range(len(lengths) - 1))
    sc.note("last pulse at %d, %+d samples of drift" % (int(pos[-1]), int(pos[-1]) - nominal))


# Give the correlator one task a cycle, with no gaps and the closer pulses of -40 ppm
for _chips, _window in ((4, 512), (8, 1024)):
    def _make_heavy(sc, chips=_chips, window=_window):
        sc.setup()
        desc = offset_desc(sc, -40.0, SPACING={4: 0, 8: 1}[chips], NSEG=3, WINDOW=window,
                           SEG_LEN0=4096, SEG_LEN1=4096, SEG_LEN2=4096, SEG_LEN3=4096,
                           PLACE=1, TAG=0x2200 + chips)
        confirm_drift(sc, desc)
        sc.run_job(desc, {"snr_db": 0.0, "ppm": -40.0})
    SCENARIOS["heavy_s%d_w%d" % (_chips, _window)] = _make_heavy


# Put the checker base at W - 64, by register and by segment 1
for _place, _label, _ppm in ((0, "reg", 40.0), (1, "prev", -40.0)):
    def _make_base(sc, place=_place, ppm=_ppm):
        sc.setup()
        desc = offset_desc(sc, ppm, SPACING=0, NSEG=3, WINDOW=512, SEG_LEN0=4096,
                           SEG_LEN1=4096, SEG_LEN2=4096, SEG_LEN3=4096, PLACE=place,
                           PLACE_LAG=472, PRE_OFFSET=24, TAG=0x2300 + place)
        job, _ = sc.run_job(desc, {"snr_db": 0.0, "ppm": ppm, "path_lag": 476.0})

        # Confirm the base and a first path inside the checked lags
        record = job.record
        if job.info["base"] != 448 or record["STATUS"] != fd.ST_OK or \
                record["REASON"] & (1 << fd.RSN_OUTSIDE):
            raise ValueError("checker base %d, status %d, reason %02x" % (
                job.info["base"], record["STATUS"], record["REASON"]))
    SCENARIOS["base448_%s" % _label] = _make_base


@scenario("latency_sweep")
def _latency_sweep(sc):
    """Back-to-back jobs over spacing, segments, W, placement and blocks, with backpressure
    and the span check on at its most tested lags and largest depth."""
    from . import span_vectors
    span_vectors.confine_taps(sc)
    sc.setup()
    sc.memory_mode(aw_ready=35, w_ready=45, b_delay=24)
    snap_base = 0x200000
    met_base = 0x800000
    pending = []

    def sweep_job(ppm, path_lag=100.0, **fields):
        count = len(pending)
        sweep = {"SEG_LEN0": 256, "SEG_LEN1": 128, "SEG_LEN2": 64, "SEG_LEN3": 256, "GAP0": 0,
                 "GAP1": int(sc.rng.integers(0, 300)), "GAP2": int(sc.rng.integers(0, 300)),
                 "SNAP_ADDR": snap_base + 0x4000 * count, "MET_ADDR": met_base + 0x1000 * count,
                 "SEED": 0x100000 * (count + 1), "TAG": 0x2400 + count}
        sweep.update(fields)
        desc = offset_desc(sc, ppm, **sweep)
        span_vectors.worst_span(desc, sc.taps)
        job = sc.push(desc)
        if not sc.start(job):
            raise ValueError("sweep job does not arm")
        frame = sc.frame_samples(job.desc, snr_db=3.0, ppm=ppm, path_lag=path_lag)
        sc.block.run(job, frame.x_i, frame.x_q)
        sc.poll(fd.A_STATUS, fd.STATUS_ARMED, fd.STATUS_ARMED)
        index = sc.start_frame(frame.x_i, frame.x_q, "R", 16)
        sc.label(index, job.desc, job.info, job.record)
        sc.latency(index, int(job.info["pos"][-1]))

        # Push the next job as soon as this record is written
        ring = sc.next_slot()
        sc.poll(fd.A_CNT_RECORDS, 0xFFFFFFFF, sc.records, POLL_TIMEOUT + len(frame.x_i) // 2)
        sc.write(fd.A_IRQ_STATUS, 0x1F)
        pending.append((job, ring, index))

    for spacing in range(3):
        chips = 4 << spacing
        for window in (256, 512, 1024):
            if window > 128 * chips:
                continue
            for nseg, place in ((0, 0), (3, 0), (3, 1)):
                for blocks in (1, 0):
                    sweep_job(float(sc.rng.uniform(-40, 40)), SPACING=spacing, NSEG=nseg,
                              WINDOW=window, PLACE=place, SNAP_EN=blocks, MET_EN=blocks)

    # Add the checker base at W - 64, where the checker finishes last, with the
    # narrowest and widest search-back
    for spacing, window in ((0, 512), (1, 1024), (2, 1024)):
        for place in (0, 1):
            for search in (15, 1023):
                sweep_job(float(sc.rng.uniform(-40, 40)), path_lag=window - 30.0,
                          SPACING=spacing, NSEG=3, WINDOW=window, PLACE=place,
                          SB_SPAN=search, NF_LOG2=8, PRE_OFFSET=40, EARLY_SPAN=8,
                          PLACE_LAG=window - 24, DC_LOG2=10, STS_OFFSET=1100)

    # Add 16,384 pulses with the checker base at W - 64. The ring holds 63 records
    # before RING_RD must move, so the sweep stops there.
    for spacing, window, place in ((0, 512, 1), (1, 1024, 0), (2, 1024, 1)):
        sweep_job(float(sc.rng.uniform(-40, 40)), path_lag=window - 30.0, SPACING=spacing,
                  NSEG=3, WINDOW=window, PLACE=place, SEG_LEN0=4096, SEG_LEN1=4096,
                  SEG_LEN2=4096, SEG_LEN3=4096, NF_LOG2=8, PRE_OFFSET=40, EARLY_SPAN=8,
                  PLACE_LAG=window - 24, DC_LOG2=10, STS_OFFSET=1100)

    # Compare every frame once the last blocks are written
    for job, ring, index in pending:
        words = sc.record_words(job, ring)
        for enable, addr, data in (("SNAP_EN", "SNAP_ADDR", job.snapshot),
                                   ("MET_EN", "MET_ADDR", job.metrics)):
            if job.desc[enable]:
                sc.wait_write(job.desc[addr] + 8 * len(data))
                words += sc.block_words(job.desc[addr], data, job.seq)
        sc.expect(words, index)


# Cycles on each side of an abort or zeroize write within which the job may
# end. The specification gives no latency for the end, so a saturated sample
# that reaches the port in this band may count for the job or not.
END_SLACK = 64

# Jobs of the job-end tests, and offsets of the aborts at the binding
SAT_JOBS = 48
BIND_OFFSETS = range(-4, 9)


def end_command(kind, slot=0):
    """Register address and data that end the job on a slot (CTRL.ABORT, or
    KEY_CMD.ZEROIZE of the slot), and the status of its record."""
    if kind == "abort":
        return fd.A_CTRL, 1, fd.ST_ABORTED
    if kind == "zeroize":
        return fd.A_KEY_CMD, 1 << 9 | slot, fd.ST_ZEROIZED
    raise ValueError("no job end %s" % kind)


def write_end(sc, kind, slot, timed_write):
    """End the job with timed_write(addr, data) of its end command, clear the slot in
    the model after a zeroize, and return the status of the ended job's record."""
    addr, data, status = end_command(kind, slot)
    timed_write(addr, data)
    if kind == "zeroize":
        sc.block.keys.zeroize(slot)
    return status


def clip_samples(rng, x_i, x_q, first, last, least=3, most=6):
    """Saturate I or Q of one sample every least to most samples from first to last, in
    place, and return which samples saturate."""
    index = first + int(rng.integers(0, most))
    while index <= last:
        part = x_i if rng.random() < 0.5 else x_q
        part[index] = int(rng.choice([-128, 127]))
        index += int(rng.integers(least, most + 1))
    return (x_i == -128) | (x_i == 127) | (x_q == -128) | (x_q == 127)


def sat_bounds(saturated, arrival, end):
    """Least and largest SAT_CNT of a job ended by a write taken in cycle end, from the
    saturated samples of its span and the cycle in which each reaches the port."""
    least = int(np.count_nonzero(saturated & (arrival < end - END_SLACK)))
    most = int(np.count_nonzero(saturated & (arrival <= end + END_SLACK)))
    return least, most


def table_set(rng, taps, tpl0):
    """MF taps and fit templates of a new generation, each set unlike the one given."""
    shipped = channel.mf_taps()
    while True:
        new_taps = [int(np.clip(t + rng.integers(-4, 5), -128, 127)) for t in shipped]
        if new_taps != list(taps):
            break
    while True:
        side = int(rng.integers(-1, 21))
        slope = int(rng.integers(-10, 11))
        new_tpl0 = [0, 0, 0, -62 + side, 124 - 2 * side, -62 + side, 0, 0]
        new_tpl1 = [0, 0, 0, -31 - slope, 0, 31 + slope, 0, 0]
        if new_tpl0 != list(tpl0):
            break
    return new_taps, new_tpl0, new_tpl1


def end_offset(k):
    """Cycle of the k-th job end after the frame-start edge, stepping through every
    phase of four cycles from 140 to 989."""
    return 140 + 18 * k + k % 4


def commit_tables(sc, taps, tpl0, tpl1):
    """Write and commit MF taps and fit templates, and wait for both builds."""
    for k, tap in enumerate(taps):
        sc.write(fd.A_MF_TAP0 + 4 * k, tap & 0xFF)
    sc.write(fd.A_MF_COMMIT, 1)
    for k in range(8):
        sc.write(fd.A_FP_TPL0 + 4 * k, tpl0[k] & 0xFF)
        sc.write(fd.A_FP_TPL1 + 4 * k, tpl1[k] & 0xFF)
    sc.write(fd.A_FP_COMMIT, 1)
    sc.poll(fd.A_MF_COMMIT, 1 << 9, 0, 2000)
    sc.poll(fd.A_FP_COMMIT, 1 << 9, 0, 2000)


def table_checks(sc, old, new):
    """Both sets swapped and nothing pending when the job bound ($bound), or both sets
    still waiting for a job when it did not."""
    swapped = "0x%03x" % (new | new << 4)
    waiting = "0x%03x" % (old | new << 4 | 1 << 8)
    for name, addr in (("mf_commit", fd.A_MF_COMMIT), ("fp_commit", fd.A_FP_COMMIT)):
        sc.keep(name, addr, 0, 10)
        sc.check("$" + name, "eq", swapped, 0, "$bound")
        sc.check("$" + name, "eq", waiting, 0, "!$bound")
    sc.keep("pending", fd.A_STATUS, 7, 2)
    sc.check("$pending", "eq", 0, 0, "$bound")
    sc.check("$pending", "eq", 3, 0, "!$bound")


def quiet_frame(sc, desc, **kwargs):
    """A frame with no saturated sample, so SAT_CNT of a cut-short job is zero."""
    for _ in range(20):
        frame = sc.frame_samples(desc, **kwargs)
        if not np.any((np.abs(frame.x_i + 0.5) > 127) | (np.abs(frame.x_q + 0.5) > 127)):
            return frame
    raise ValueError("every frame saturates")


def check_irq(sc, bits):
    """IRQ_STATUS and the irq pin with every source enabled, then clear."""
    sc.read(fd.A_IRQ_STATUS, bits, 0x1F)
    sc.irq_level(1)
    sc.write(fd.A_IRQ_STATUS, 0x1F)
    sc.idle(4)
    sc.irq_level(0)
    sc.read(fd.A_IRQ_STATUS, 0, 0x1F)
    sc.irq_pending = False


def cut_record(sc, job, status, bound=True):
    """Expected record of a job that ends early; a bound one keeps FRAME_TS."""
    if job.record is not None and job.record["STATUS"] != status:
        raise ValueError("model gives status %d, not %d" % (job.record["STATUS"], status))
    job.record = {"SEQ": job.seq, "STATUS": status, "TAG": job.desc["TAG"], "FRAME_TS": 0}
    slot = sc.next_slot()
    sc.poll(fd.A_CNT_RECORDS, 0xFFFFFFFF, sc.records)
    sc.expect(sc.record_words(job, slot, frame_bound=bound), sc.frames - 1 if bound else -1)


def bound_job(sc, desc, valid_hole=False):
    """Push a job, replay its frame and wait until it has bound."""
    job = sc.push(desc)
    if not sc.start(job):
        raise ValueError("job does not arm")
    frame = quiet_frame(sc, job.desc, snr_db=5.0)
    valid = None
    if valid_hole:
        valid = np.ones((len(frame.x_i) + 1) // 2, dtype=np.int64)
        valid[len(valid) // 2] = 0
    sc.poll(fd.A_STATUS, fd.STATUS_ARMED, fd.STATUS_ARMED)
    sc.start_frame(frame.x_i, frame.x_q, "R", 16, valid)
    sc.poll(fd.A_STATUS, fd.STATUS_RUNNING, fd.STATUS_RUNNING)
    return job


@scenario("error_table")
def _error_table(sc):
    """Every status and interrupt of the specification's tables, with the record and irq."""
    rec_bits = (1 << fd.IRQ_REC_WRITTEN) | (1 << fd.IRQ_VERDICT)
    block_done = 1 << fd.IRQ_BLOCK_DONE
    dma_err = 1 << fd.IRQ_DMA_ERR
    sc.setup(key_slots=(0, 2))
    sc.write(fd.A_IRQ_ENABLE, 0x1F)
    good = default_desc(WINDOW=512, SEG_LEN0=1024, FP_SHIFT=auto_fp_shift(1024), TAG=0x3000)

    sc.note("INVALID")
    job = sc.push(dict(good, SPACING=3, TAG=0x3001))
    sc.start(job)
    cut_record(sc, job, fd.ST_INVALID, bound=False)
    check_irq(sc, rec_bits)

    sc.note("KEY, empty slot")
    job = sc.push(dict(good, SLOT=5, TAG=0x3002))
    sc.start(job)
    cut_record(sc, job, fd.ST_KEY, bound=False)
    check_irq(sc, rec_bits)

    sc.note("KEY, counter range below the high-water mark")
    sc.run_job(dict(good, TAG=0x300B, SEED=0x1000), {"snr_db": 5.0}, irq=(rec_bits, 0x1F),
               pin=1)
    job = sc.push(dict(good, TAG=0x300C, SEED=0x1004))
    sc.start(job)
    cut_record(sc, job, fd.ST_KEY, bound=False)
    check_irq(sc, rec_bits)

    sc.note("ABORTED after the binding")
    job = bound_job(sc, dict(good, TAG=0x3003, SEED=0x2000))
    sc.idle(1000)
    sc.write(fd.A_CTRL, 1)
    cut_record(sc, job, fd.ST_ABORTED)
    check_irq(sc, rec_bits)

    sc.note("ZEROIZED after the binding")
    job = bound_job(sc, dict(good, SLOT=2, TAG=0x3004))
    sc.idle(1000)
    sc.write(fd.A_KEY_CMD, (1 << 9) | 2)
    sc.block.keys.zeroize(2)
    sc.poll(fd.A_KEY_STATUS, 0x100FF, 0x00001)
    cut_record(sc, job, fd.ST_ZEROIZED)
    check_irq(sc, rec_bits)

    sc.note("SAMPLE_GAP after the binding")
    job = bound_job(sc, dict(good, TAG=0x3005, SEED=0x3000), valid_hole=True)
    cut_record(sc, job, fd.ST_SAMPLE_GAP)
    check_irq(sc, rec_bits)

    sc.note("NO_PATH with both blocks")
    nopath = dict(good, TAG=0x3006, SEED=0x4000, THR_MIN=0xFFFFFFFF, SNAP_EN=1, MET_EN=1,
                  SNAP_ADDR=SNAP_BASE, MET_ADDR=MET_BASE)
    job, _ = sc.run_job(nopath, {"amplitude": 0.0}, irq=(rec_bits | block_done, 0x1F), pin=1)
    if job.record["STATUS"] != fd.ST_NO_PATH:
        raise ValueError("no-path job has status %d" % job.record["STATUS"])

    sc.note("DMA_ERR on the metrics data, trailer written without error")
    met_addr = MET_BASE + 0x2000
    sc.memory_mode(aw_ready=70, w_ready=70, b_delay=4, err_lo=met_addr, err_hi=met_addr + 0x400)
    sc.run_job(dict(good, TAG=0x3007, SEED=0x5000, MET_EN=1, MET_ADDR=met_addr),
               {"snr_db": 5.0}, met_error=True, irq=(rec_bits | block_done | dma_err, 0x1F),
               pin=1)
    sc.read(fd.A_DMA_ERR, 0)

    sc.note("DMA_ERR on the record")
    slot = (sc.records - sc.ring_start) % sc.ring_size
    record_addr = RING_BASE + 64 * slot
    sc.memory_mode(err_lo=record_addr, err_hi=record_addr + 64)
    job, _ = sc.run_job(dict(good, TAG=0x3008, SEED=0x6000), {"snr_db": 5.0},
                        irq=(rec_bits | dma_err, 0x1F), pin=1, record_error=True)
    sc.read(fd.A_RING_WR, (slot + 1) % sc.ring_size)
    sc.memory_mode()

    sc.note("MISSED while the head job waits for a ring slot")
    sc.write(fd.A_RING_SIZE, 2)
    sc.ring_size = 2
    sc.ring_start = sc.records
    sc.read(fd.A_RING_WR, 0)
    sc.run_job(dict(good, TAG=0x3009, SEED=0x7000), {"snr_db": 5.0})
    sc.read(fd.A_RING_WR, 1)
    waiting = sc.push(dict(good, TAG=0x300A, SEED=0x8000))
    sc.start(waiting)
    sc.idle(500)
    sc.read(fd.A_STATUS, 1, fd.STATUS_ARMED | 0x7)
    edge = np.zeros(64, dtype=np.int64)
    sc.start_frame(edge, edge, "R", 16)
    sc.idle(200)
    sc.read(fd.A_CNT_MISSED, 1)
    check_irq(sc, 1 << fd.IRQ_MISSED)
    sc.write(fd.A_RING_RD, 1)
    sc.play(waiting, {"snr_db": 5.0}, irq=(rec_bits, 0x1F), pin=1)
    sc.read(fd.A_RING_WR, 0)
    sc.read(fd.A_CNT_MISSED, 1)


def replayed_frame(sc, desc, frame_kwargs):
    """Model run of the frame that the next run_job draws, leaving the generator as it was."""
    state = sc.rng.bit_generator.state
    frame = sc.frame_samples(desc, **frame_kwargs)
    sc.rng.bit_generator.state = state
    key = sc.block.keys.keys[desc["SLOT"]]
    rec, _, _, info = core.run_frame(desc, key, sc.taps, sc.tpl0, sc.tpl1, frame.x_i, frame.x_q)
    return rec, info


def noise_outcome(desc, info, e_noise):
    """Reason bits at the first path for one E_NOISE value."""
    count = int(np.count_nonzero(info["used"]))
    return core.checker_metrics(info["acc"], dict(desc, E_NOISE=e_noise), info["fp"]["L"],
                                info["base"], count)["REASON"]


def noise_value(case, desc, rec, info):
    """E_NOISE for one case of checks_noise, from the frame's own accumulators."""
    i = info["fp"]["L"] - info["base"]
    e_f = int(info["acc"]["E"][i])
    t2 = int(info["acc"]["T_I"][i]) ** 2 + int(info["acc"]["T_Q"][i]) ** 2
    coh_pass = e_f - t2 // (desc["COH_THR"] * rec["N"])
    early = 1 << fd.RSN_EARLY
    if case == "coherence fails":
        return coh_pass - 1
    if case == "coherence passes":
        return coh_pass
    if case.startswith("early"):
        scan = [noise_outcome(desc, info, v) & early for v in range(0, 2 * e_f)]
        edges = [v for v in range(1, len(scan)) if scan[v] != scan[v - 1]]
        if not edges:
            return None
        below, above = edges[0] - 1, edges[0]
        failing = below if scan[below] else above
        passing = above if scan[below] else below
        return failing if case == "early fails" else passing
    if case == "signal clamped":
        return e_f + 1000
    return (1 << 32) - 1


@scenario("checks_noise")
def _checks_noise(sc):
    """E_NOISE values that flip the coherence and early-lag tests each way."""
    sc.setup()
    cases = ("coherence fails", "coherence passes", "early fails", "early passes",
             "signal clamped", "largest field")
    expected = {"coherence fails": (fd.RSN_COHERENCE, 1),
                "coherence passes": (fd.RSN_COHERENCE, 0),
                "early fails": (fd.RSN_EARLY, 1),
                "early passes": (fd.RSN_EARLY, 0)}
    for k, case in enumerate(cases):
        desc = default_desc(WINDOW=256, SEG_LEN0=384, FP_SHIFT=auto_fp_shift(384), COH_THR=0xFF,
                            EARLY_SPAN=4, EARLY_THR=0x20, OVR_MAX=0xFFFF, PHA_MIN=0,
                            DISP_MAX=64, MET_EN=1, MET_ADDR=MET_BASE + 0x1000 * k,
                            SEED=0x20000 * (k + 1),
                            TAG=0x3000 + k)
        frame_kwargs = {"snr_db": -3.0, "path_lag": 100.0}
        rec, info = replayed_frame(sc, desc, frame_kwargs)
        if rec["STATUS"] != fd.ST_OK:
            raise ValueError("%s: the frame has no path" % case)
        value = noise_value(case, desc, rec, info)
        if value is None or not 0 <= value < 1 << 32:
            raise ValueError("%s: no E_NOISE value" % case)
        reason = noise_outcome(desc, info, value)
        if case in expected:
            bit, state = expected[case]
            if (reason >> bit & 1) != state:
                raise ValueError("%s: reason %02x" % (case, reason))
        sc.note("%s: E_NOISE %d, reason %02x" % (case, value, reason))
        sc.run_job(dict(desc, E_NOISE=value), frame_kwargs)


@scenario("attack_seg1")
def _attack_seg1(sc):
    """Attacker in segment 1 only under previous-segment placement."""
    sc.setup()
    cases = (
        (1, (512, 512, 64, 64), "edlc", 15.0, 6.0),
        (1, (256, 768, 64, 64), "cicada", 20.0, 4.0),
        (2, (384, 256, 256, 64), "edlc", 5.0, 9.0),
    )
    for k, (nseg, lengths, attack, power, shift) in enumerate(cases):
        count = sum(lengths[1:nseg + 1])
        desc = default_desc(WINDOW=512, PLACE=1, NSEG=nseg, SEG_LEN0=lengths[0],
                            SEG_LEN1=lengths[1], SEG_LEN2=lengths[2], SEG_LEN3=lengths[3],
                            GAP0=40, GAP1=0, FP_SHIFT=auto_fp_shift(count), MET_EN=1,
                            MET_ADDR=MET_BASE + 0x1000 * k, SEED=0x30000 * (k + 1),
                            TAG=0x3100 + k)
        frame_kwargs = {"snr_db": 0.0, "path_lag": 110.0, "attack": attack, "attack_db": power,
                        "attack_shift": shift, "attack_segments": (0,)}
        rec, info = replayed_frame(sc, desc, frame_kwargs)
        sc.note("%s in segment 1 at %+.0f dB, checker base %d, first path %s" % (
            attack, power, info["base"], info["fp"].get("L")))
        sc.run_job(desc, frame_kwargs)


# Every attack kind and variant, and aliased multipath at spacing 4

# An attacked frame counts when its first path moves 1 m (3.3 samples) earlier
ATTACK_MOVE = 3.3
ATTACK_ATTEMPTS = 200
VARIANT_LABELS = {"scaled": "head and commit at one scale", "raised": "commit raised",
                  "commit_only": "commit only"}
REASON_NAMES = ((fd.RSN_COHERENCE, "coherence"), (fd.RSN_PHASE, "phase agreement"),
                (fd.RSN_DISPERSION, "dispersion"), (fd.RSN_EARLY, "early-lag energy"),
                (fd.RSN_OVER_ENERGY, "over-energy"))


class AttackCase:
    """One attacked frame: the attack, the job and what the frame must show."""

    def __init__(self, kind, variant, power, spacing, pulses, window, snr,
                 channel_kind="multipath", commit_raise=None, pk_log2=None, clip=False,
                 move=ATTACK_MOVE):
        self.kind = kind
        self.variant = variant
        self.power = power
        self.spacing = spacing
        self.pulses = pulses
        self.window = window
        self.snr = snr
        self.channel_kind = channel_kind
        self.commit_raise = commit_raise
        self.pk_log2 = pk_log2
        self.clip = clip
        self.move = move

    def name(self):
        text = "Cicada"
        if self.kind == "edlc":
            text = "early-detect/late-commit, %s," % VARIANT_LABELS[self.variant]
        power = "%+.0f dB" % self.power if self.power else "0 dB"
        return "%s at %s, spacing %d, N %d, W %d" % (text, power, 4 << self.spacing,
                                                     self.pulses, self.window)


# The commit-only frame at 4,096 pulses takes PK_LOG2 = 0, so THR comes from the
# noise floor and the far MF taps can carry committed energy to earlier lags.
# The raised frame at -10 dB is there for the clipping it causes, and moves the
# first path by at least one sample.
ATTACK_CASES = (
    AttackCase("cicada", None, 20.0, 0, 64, 256, (0.0, 5.0), "single", clip=True),
    AttackCase("cicada", None, 10.0, 2, 128, 1024, (-5.0, 5.0)),
    AttackCase("cicada", None, 0.0, 1, 64, 512, (3.0, 5.0), "single"),
    AttackCase("edlc", "scaled", 15.0, 0, 1024, 512, (-5.0, 5.0)),
    AttackCase("edlc", "scaled", 5.0, 2, 64, 1024, (0.0, 5.0)),
    AttackCase("edlc", "scaled", 20.0, 1, 2048, 1024, (-10.0, 0.0)),
    AttackCase("edlc", "raised", -10.0, 0, 128, 256, (0.0, 5.0), commit_raise=1.0, clip=True,
               move=1.0),
    AttackCase("edlc", "raised", 5.0, 1, 128, 384, (-5.0, 5.0)),
    AttackCase("edlc", "raised", 15.0, 2, 512, 1024, (-5.0, 5.0)),
    AttackCase("edlc", "commit_only", 20.0, 0, 4096, 512, (-5.0, -5.0), "single", pk_log2=0),
    AttackCase("edlc", "commit_only", 10.0, 1, 256, 512, (-15.0, -5.0)),
    AttackCase("edlc", "commit_only", 15.0, 2, 128, 1024, (-15.0, -5.0)),
)


def host_fields(desc, taps):
    """First-path and checker fields of the host policy for the job's N."""
    # Import here, because the rate module imports this one
    from . import rates
    return rates.frame_fields(desc, taps)


def verdict_text(record):
    """Model verdict of a record in words."""
    if record["STATUS"] != fd.ST_OK:
        return "status %d" % record["STATUS"]
    if record["REASON"] >> fd.RSN_OUTSIDE & 1:
        return "first path outside the checked lags"
    if record["PASS"]:
        return "pass"
    names = [name for bit, name in REASON_NAMES if record["REASON"] >> bit & 1]
    return "reject (%s)" % ", ".join(names)


def attack_draw(case, draw):
    """Frame arguments and attacker seed of one candidate frame of a case."""
    if case.channel_kind == "single":
        profile = (np.array([0.0]), np.array([1.0 + 0j]))
    else:
        profile = channel.multipath_profile(draw)
    kwargs = {"snr_db": float(draw.uniform(*case.snr)), "ppm": float(draw.uniform(-40, 40)),
              "path_lag": float(draw.uniform(96, 112)), "profile": profile,
              "attack": case.kind, "attack_db": case.power,
              "attack_shift": float(draw.uniform(3.3, 10.0)),
              "commit_latency": float(draw.uniform(0.5, 2.0)),
              "edlc_variant": case.variant or "scaled",
              "commit_raise": case.commit_raise}
    if case.commit_raise is None:
        kwargs["commit_raise"] = float(draw.random())
    return kwargs, int(draw.integers(0, 1 << 62))


def unattacked(kwargs):
    """Frame arguments without the attacker."""
    attack = ("attack", "attack_db", "attack_shift", "commit_latency", "edlc_variant",
              "commit_raise", "attack_rng")
    return {name: value for name, value in kwargs.items() if name not in attack}


def twin_runs(sc, desc, kwargs, attack_seed):
    """Model records of the frame that the next draw gives, with and without its attacker.

    Both come from the generator's current state, which is left as it was, so
    the twins share the channel, the noise and the carrier phase.
    """
    key = sc.block.keys.keys[desc["SLOT"]]
    state = sc.rng.bit_generator.state
    twin = sc.frame_samples(desc, **unattacked(kwargs))
    sc.rng.bit_generator.state = state
    attacked = sc.frame_samples(desc, attack_rng=np.random.default_rng(attack_seed), **kwargs)
    sc.rng.bit_generator.state = state

    # Tune the NCO to the carrier phase that both frames share
    inc, phase = channel.nco_fields(twin)
    desc.update({"NCO_INC": inc, "NCO_PHASE0": phase})
    records = []
    for frame in (twin, attacked):
        rec, _, _, info = core.run_frame(desc, key, sc.taps, sc.tpl0, sc.tpl1, frame.x_i,
                                         frame.x_q)
        records.append((rec, info))
    return records


def attack_done(case, twin, rec):
    """True when the attacker moved the first path as far as the case needs, inside the
    checked lags, and for a clipping case, clipped the ADC where its twin did not."""
    if twin["STATUS"] != fd.ST_OK or rec["STATUS"] != fd.ST_OK:
        return False
    if rec["REASON"] >> fd.RSN_OUTSIDE & 1:
        return False
    if twin["FP_Q6"] - rec["FP_Q6"] < 64 * case.move:
        return False
    return not case.clip or (twin["SAT_CNT"] == 0 and rec["SAT_CNT"] > 0)


def attack_frame(sc, case, desc, index):
    """First candidate frame of a case whose attacker does what the case is for."""
    for attempt in range(ATTACK_ATTEMPTS):
        draw = np.random.default_rng([0xA77, index, attempt])
        kwargs, attack_seed = attack_draw(case, draw)
        desc["DRIFT"] = channel.ppm_fields(kwargs["ppm"])[0]
        desc["PLACE_LAG"] = int(round(kwargs["path_lag"] + 8 + draw.uniform(-4, 4)))
        (twin, _), (rec, info) = twin_runs(sc, desc, kwargs, attack_seed)
        if attack_done(case, twin, rec):
            return kwargs, attack_seed, twin, rec, info
    raise ValueError("%s: no frame in %d moves the first path %.1f samples" % (
        case.name(), ATTACK_ATTEMPTS, case.move))


def attack_note(sc, case, desc, kwargs, twin, rec):
    sc.note("%s, PK_LOG2 %d: shift %.2f, latency %.2f, per-pulse SNR %.1f dB" % (
        case.name(), desc["PK_LOG2"], kwargs["attack_shift"], kwargs["commit_latency"],
        kwargs["snr_db"]))
    sc.note("model first path %.2f against %.2f unattacked, SAT_CNT %d against %d, "
            "verdict %s" % (rec["FP_Q6"] / 64.0, twin["FP_Q6"] / 64.0, rec["SAT_CNT"],
                            twin["SAT_CNT"], verdict_text(rec)))


@scenario("attack_variants")
def _attack_variants(sc):
    """Cicada and the three early-detect/late-commit variants across powers, spacings and N."""
    sc.setup()
    for k, case in enumerate(ATTACK_CASES):
        desc = default_desc(SPACING=case.spacing, WINDOW=case.window, SEG_LEN0=case.pulses,
                            SNAP_EN=1, MET_EN=1, SNAP_ADDR=SNAP_BASE + 0x4000 * k,
                            MET_ADDR=MET_BASE + 0x1000 * k, SEED=0x90000 * (k + 1),
                            TAG=0x6000 + k)
        host_fields(desc, sc.taps)
        if case.pk_log2 is not None:
            desc["PK_LOG2"] = case.pk_log2
        kwargs, attack_seed, twin, rec, _ = attack_frame(sc, case, desc, k)
        attack_note(sc, case, desc, kwargs, twin, rec)
        job, _ = sc.run_job(desc, dict(kwargs, attack_rng=np.random.default_rng(attack_seed)))

        # Confirm that the replayed frame is the one the search found
        if dict(job.record, SEQ=0) != rec:
            raise ValueError("%s: the replayed frame differs from the one found" % case.name())


def alias_energy(sc, desc, frame_kwargs, first_only):
    """Checker energy at the first path, with every path and with the first path alone."""
    key = sc.block.keys.keys[desc["SLOT"]]
    state = sc.rng.bit_generator.state
    energies = []
    for kwargs in (frame_kwargs, dict(frame_kwargs, profile=first_only)):
        frame = sc.frame_samples(desc, **kwargs)
        sc.rng.bit_generator.state = state
        rec, _, _, info = core.run_frame(desc, key, sc.taps, sc.tpl0, sc.tpl1, frame.x_i,
                                         frame.x_q)
        energies.append((rec, info))
    (rec, info), (_, alone) = energies
    i = info["fp"]["L"] - info["base"]
    return rec, info, int(info["acc"]["E"][i]), int(alone["acc"]["E"][i])


@scenario("alias_s4")
def _alias_s4(sc):
    """Legitimate multipath at spacing 4 whose late paths alias onto the checked lags."""
    sc.setup()
    single = (np.array([0.0]), np.array([1.0 + 0j]))
    cases = (
        ("delay spread of 48 samples", 1024, 512, 3.0,
         (0.0, 3.0, 16.2, 24.5, 39.8, 48.1), (0.0, 3.0, 0.0, -1.0, -3.0, -4.0)),
        ("weak first path 2.5 samples ahead of a path 6 dB stronger", 512, 256, 0.0,
         (0.0, 2.5), (0.0, 6.0)),
        ("64 pulses, delay spread of 32 samples", 64, 256, 5.0,
         (0.0, 8.0, 16.1, 23.9, 32.0), (0.0, 3.0, 2.0, 1.0, 0.0)),
    )
    for k, (text, npulses, window, snr, delays, powers) in enumerate(cases):
        ppm = float(sc.rng.uniform(-40, 40))
        path = float(sc.rng.uniform(96, 112))
        phases = np.exp(2j * np.pi * sc.rng.random(len(delays)))
        gains = 10 ** (np.array(powers) / 20) * phases / phases[0]
        profile = (np.array(delays), gains)
        desc = default_desc(SPACING=0, WINDOW=window, SEG_LEN0=npulses,
                            DRIFT=channel.ppm_fields(ppm)[0], PLACE_LAG=int(round(path + 8)),
                            SNAP_EN=1, MET_EN=1, SNAP_ADDR=SNAP_BASE + 0x4000 * k,
                            MET_ADDR=MET_BASE + 0x1000 * k, SEED=0xA0000 * (k + 1),
                            TAG=0x6100 + k)
        host_fields(desc, sc.taps)
        frame_kwargs = {"snr_db": snr, "ppm": ppm, "path_lag": path, "profile": profile}
        state = sc.rng.bit_generator.state
        inc, phase = channel.nco_fields(sc.frame_samples(desc, **frame_kwargs))
        sc.rng.bit_generator.state = state
        desc.update({"NCO_INC": inc, "NCO_PHASE0": phase})
        rec, info, energy, alone = alias_energy(sc, desc, frame_kwargs, single)
        if rec["STATUS"] != fd.ST_OK or rec["REASON"] >> fd.RSN_OUTSIDE & 1:
            raise ValueError("%s: model status %d, reason %02x" % (text, rec["STATUS"],
                                                                  rec.get("REASON", 0)))

        # Confirm that the late paths at least double E at the first path, or that
        # the weak first path is found ahead of the peak
        fpr = info["fp"]
        first_lag = path + channel.MF_CENTRE
        if len(delays) > 2 and energy < 2 * alone:
            raise ValueError("%s: E at the first path %d, %d from the first path alone" % (
                text, energy, alone))
        if len(delays) == 2 and (abs(rec["FP_Q6"] / 64.0 - first_lag) > 1.0 or
                                 fpr["PEAK_LAG"] < fpr["ANCHOR"] + 2):
            raise ValueError("%s: first path %.2f, true first path %.2f, peak %d" % (
                text, rec["FP_Q6"] / 64.0, first_lag, fpr["PEAK_LAG"]))
        sc.note("%s: N %d, W %d, per-pulse SNR %.1f dB, first path %.2f (true %.2f), "
                "peak %d" % (text, npulses, window, snr, rec["FP_Q6"] / 64.0, first_lag,
                             fpr["PEAK_LAG"]))
        sc.note("E at the first path %d, %d from the first path alone, model verdict %s" % (
            energy, alone, verdict_text(rec)))
        job, _ = sc.run_job(desc, frame_kwargs)
        if dict(job.record, SEQ=0) != rec:
            raise ValueError("%s: the replayed frame differs from the checked one" % text)


def pinned_frame(sc, desc, frame_kwargs):
    """Model record and details of the frame that the next run_job draws."""
    rec, info = replayed_frame(sc, desc, frame_kwargs)
    if rec["STATUS"] != fd.ST_OK:
        raise ValueError("tag %04x: model status %d, not OK" % (desc["TAG"], rec["STATUS"]))
    return rec, info


# Run the widest search-back at W = 1,024 with segment 1 placing the checker at 0
for _pk_log2 in (4, 1):
    def _make_worst_place(sc, pk_log2=_pk_log2):
        sc.setup()
        sc.memory_mode(aw_ready=40, w_ready=50, b_delay=16)
        for k, spacing in enumerate((1, 2)):
            ppm = (-40.0, 40.0)[k]
            desc = offset_desc(sc, ppm, SPACING=spacing, NSEG=3, WINDOW=1024, PLACE=1,
                               SEG_LEN0=512, SEG_LEN1=256, SEG_LEN2=128, SEG_LEN3=512,
                               GAP0=0, GAP1=40, GAP2=0, SB_SPAN=1023, PK_LOG2=pk_log2,
                               NF_LOG2=3, PLACE_LAG=500, PRE_OFFSET=40, EARLY_SPAN=8,
                               SEED=0x40000 * (k + 1), TAG=0x5000 + 16 * pk_log2 + k)

            # Put the first path early and a stronger path 980 samples later, so
            # both searches start near lag 1,000 and run back over the window
            profile = (np.array([0.0, 980.0]), np.array([1.0 + 0j, 1.2j]))
            frame_kwargs = {"snr_db": 10.0, "ppm": ppm, "path_lag": 14.0, "profile": profile}
            rec, info = pinned_frame(sc, desc, frame_kwargs)
            fpr = info["fp"]
            if info["base"] != 0 or fpr["PEAK_LAG"] - fpr["L"] < 900:
                raise ValueError("base %d, first path %d, peak %d" % (
                    info["base"], fpr["L"], fpr["PEAK_LAG"]))
            sc.note("spacing %d chips, PK_LOG2 %d: base 0, first path %d, peak %d" % (
                4 << spacing, pk_log2, fpr["L"], fpr["PEAK_LAG"]))
            sc.run_job(desc, frame_kwargs)
    SCENARIOS["worst_place_pk%d" % _pk_log2] = _make_worst_place


@scenario("latency_sweep_fp")
def _latency_sweep_fp(sc):
    """The latency sweep with PK_LOG2 = 1 and the widest search-back on every job, and the
    span check on at its most tested lags and largest depth."""
    from . import span_vectors
    span_vectors.confine_taps(sc)
    sc.setup()
    sc.memory_mode(aw_ready=35, w_ready=45, b_delay=24)
    pending = []

    def sweep_job(ppm, path_lag=100.0, profile=None, **fields):
        count = len(pending)
        sweep = {"SEG_LEN0": 256, "SEG_LEN1": 128, "SEG_LEN2": 64, "SEG_LEN3": 256, "GAP0": 0,
                 "GAP1": int(sc.rng.integers(0, 300)), "GAP2": int(sc.rng.integers(0, 300)),
                 "PK_LOG2": 1, "SB_SPAN": 1023, "SNAP_ADDR": 0x200000 + 0x4000 * count,
                 "MET_ADDR": 0x800000 + 0x1000 * count, "SEED": 0x100000 * (count + 1),
                 "TAG": 0x5100 + count}
        sweep.update(fields)
        desc = offset_desc(sc, ppm, **sweep)
        span_vectors.worst_span(desc, sc.taps)
        job = sc.push(desc)
        if not sc.start(job):
            raise ValueError("sweep job does not arm")
        frame = sc.frame_samples(job.desc, snr_db=3.0, ppm=ppm, path_lag=path_lag,
                                 profile=profile)
        sc.block.run(job, frame.x_i, frame.x_q)
        if job.record["STATUS"] != fd.ST_OK:
            raise ValueError("sweep job %d: model status %d" % (count, job.record["STATUS"]))
        sc.poll(fd.A_STATUS, fd.STATUS_ARMED, fd.STATUS_ARMED)
        index = sc.start_frame(frame.x_i, frame.x_q, "R", 16)
        sc.label(index, job.desc, job.info, job.record)
        sc.latency(index, int(job.info["pos"][-1]))

        # Push the next job as soon as this record is written
        ring = sc.next_slot()
        sc.poll(fd.A_CNT_RECORDS, 0xFFFFFFFF, sc.records, POLL_TIMEOUT + len(frame.x_i) // 2)
        sc.write(fd.A_IRQ_STATUS, 0x1F)
        pending.append((job, ring, index))

    for spacing in range(3):
        chips = 4 << spacing
        for window in (256, 512, 1024):
            if window > 128 * chips:
                continue
            for nseg, place in ((0, 0), (3, 0), (3, 1)):
                for blocks in (1, 0):
                    sweep_job(float(sc.rng.uniform(-40, 40)), SPACING=spacing, NSEG=nseg,
                              WINDOW=window, PLACE=place, SNAP_EN=blocks, MET_EN=blocks)

    # Add 16,384 pulses with the peak at the end of the window and the first path
    # near its start. The ring holds 63 records before RING_RD must move, so the
    # sweep stops there.
    for spacing, window, place in ((0, 512, 1), (1, 1024, 0), (2, 1024, 1)):
        late = (np.array([0.0, window - 44.0]), np.array([1.0 + 0j, 1.2j]))
        sweep_job(float(sc.rng.uniform(-40, 40)), path_lag=14.0, profile=late,
                  SPACING=spacing, NSEG=3, WINDOW=window, PLACE=place, SEG_LEN0=4096,
                  SEG_LEN1=4096, SEG_LEN2=4096, SEG_LEN3=4096, NF_LOG2=3, PRE_OFFSET=40,
                  EARLY_SPAN=8, PLACE_LAG=40)

    # Add the checker base at W - 64, and a peak at the end of the window with
    # the first path near the start, so the search-back runs over the whole window
    for spacing, window in ((0, 512), (1, 1024), (2, 1024)):
        for place in (0, 1):
            sweep_job(float(sc.rng.uniform(-40, 40)), path_lag=window - 30.0,
                      SPACING=spacing, NSEG=3, WINDOW=window, PLACE=place, NF_LOG2=8,
                      PRE_OFFSET=40, EARLY_SPAN=8, PLACE_LAG=window - 24, DC_LOG2=10,
                      STS_OFFSET=1100)
            late = (np.array([0.0, window - 44.0]), np.array([1.0 + 0j, 1.2j]))
            sweep_job(float(sc.rng.uniform(-40, 40)), path_lag=14.0, profile=late,
                      SPACING=spacing, NSEG=3, WINDOW=window, PLACE=place, NF_LOG2=3,
                      PRE_OFFSET=40, EARLY_SPAN=8, PLACE_LAG=40)

    # Compare every frame once the last blocks are written
    for job, ring, index in pending:
        words = sc.record_words(job, ring)
        for enable, addr, data in (("SNAP_EN", "SNAP_ADDR", job.snapshot),
                                   ("MET_EN", "MET_ADDR", job.metrics)):
            if job.desc[enable]:
                sc.wait_write(job.desc[addr] + 8 * len(data))
                words += sc.block_words(job.desc[addr], data, job.seq)
        sc.expect(words, index)


@scenario("record_saturation")
def _record_saturation(sc):
    """FLOOR and THR above 2^32 - 1, from the noise floor and from the peak."""
    sc.setup()
    tilted = np.array([1.0 + 1.0j]) / np.sqrt(2)
    cases = (
        ("THR from the floor", {"THR_FACTOR": 0xC0, "PK_LOG2": 4, "PLACE_LAG": 110},
         (np.array([0.0, 100.0]), np.array([0.4 + 0j, tilted[0]])), (0, 1)),
        ("FLOOR and THR at THR_FACTOR 1.0", {"THR_FACTOR": 0x10, "PK_LOG2": 4, "PLACE_LAG": 24},
         (np.array([0.0]), tilted), (1, 1)),
        ("THR from the peak at PK_LOG2 1", {"THR_FACTOR": 0xC0, "PK_LOG2": 1, "PLACE_LAG": 130},
         (np.array([0.0]), tilted), (0, 1)),
    )
    for k, (text, fields, profile, saturated) in enumerate(cases):
        desc = default_desc(WINDOW=256, SEG_LEN0=512, FP_SHIFT=0, MF_SHIFT=5, NF_LOG2=3,
                            SB_SPAN=31, THR_MIN=1024, PRE_OFFSET=24, EARLY_SPAN=2, MET_EN=1,
                            MET_ADDR=MET_BASE + 0x1000 * k, SEED=0x50000 * (k + 1),
                            TAG=0x5200 + k, **fields)

        # Place the floor path in lags 0 to 7, or the only path at lag 111
        lag = -4.0 if k < 2 else 104.0
        frame_kwargs = {"amplitude": 48.0, "noise_sigma": 4.0, "profile": profile,
                        "path_lag": lag}
        rec, info = pinned_frame(sc, desc, frame_kwargs)
        fpr = info["fp"]
        full = (fpr["FLOOR_FULL"] > 0xFFFFFFFF, fpr["THR_FULL"] > 0xFFFFFFFF)
        if full != saturated or rec["REASON"] & (1 << fd.RSN_OUTSIDE):
            raise ValueError("%s: FLOOR %d, THR %d, reason %02x" % (
                text, fpr["FLOOR_FULL"], fpr["THR_FULL"], rec["REASON"]))
        sc.note("%s: FLOOR %d, THR %d, FP_Q6 %d" % (text, fpr["FLOOR_FULL"], fpr["THR_FULL"],
                                                    rec["FP_Q6"]))
        sc.run_job(desc, frame_kwargs)


@scenario("fp_lag0")
def _fp_lag0(sc):
    """First path and fit anchor at lag 0 with the shipped templates and host fields."""
    sc.setup()
    for k, lag in enumerate((-7.5, -7.25)):
        desc = default_desc(WINDOW=256, SEG_LEN0=256, FP_SHIFT=auto_fp_shift(256), NF_LOG2=8,
                            THR_MIN=1024, PK_LOG2=4, SB_SPAN=31, PLACE_LAG=0, PRE_OFFSET=0,
                            EARLY_SPAN=0, MET_EN=1, MET_ADDR=MET_BASE + 0x1000 * k,
                            SEED=0x60000 * (k + 1), TAG=0x5300 + k)

        # Centre the matched-filter peak on lag 0, so e[-1] enters the fit as zero
        frame_kwargs = {"snr_db": 10.0, "path_lag": lag,
                        "profile": (np.array([0.0]), np.array([1.0 + 0j]))}
        rec, info = pinned_frame(sc, desc, frame_kwargs)
        fpr = info["fp"]
        if fpr["L"] != 0 or fpr["ANCHOR"] != 0 or rec["REASON"] & (1 << fd.RSN_OUTSIDE):
            raise ValueError("first path %d, anchor %d" % (fpr["L"], fpr["ANCHOR"]))
        sc.note("first path at lag 0, FP_Q6 %d" % rec["FP_Q6"])
        sc.run_job(desc, frame_kwargs)


def flipped_fraction(fpr, tpl0, tpl1):
    """Fraction with the initial term added instead of subtracted."""
    return core.fit_fraction(fpr["NUM"] + sum(tpl1), fpr["DEN"] + sum(tpl0))


def flipped_fp_q6(fpr, tpl0, tpl1):
    """FP_Q6 with the initial term added instead of subtracted."""
    return core.q10_to_q6(1024 * fpr["ANCHOR"] + flipped_fraction(fpr, tpl0, tpl1))


@scenario("fp_tpl_offset")
def _fp_tpl_offset(sc):
    """Templates whose words do not sum to zero: FP_Q6 of -64 and the initial term."""
    sc.tpl0 = [0, 0, 0, -127, 127, 0, 0, 0]
    sc.tpl1 = [0, 0, 0, 0, -127, 0, 0, 0]
    sc.block = Block(sc.taps, sc.tpl0, sc.tpl1)
    sc.setup()

    # Saturate the fraction at -64 with the anchor at lag 0
    desc = default_desc(WINDOW=256, SEG_LEN0=256, FP_SHIFT=auto_fp_shift(256), NF_LOG2=8,
                        THR_FACTOR=0, THR_MIN=1024, PK_LOG2=0, SB_SPAN=31, PLACE_LAG=0,
                        PRE_OFFSET=0, EARLY_SPAN=0, MET_EN=1, MET_ADDR=MET_BASE,
                        SEED=0x70000, TAG=0x5400)
    frame_kwargs = {"snr_db": 10.0, "path_lag": -7.5,
                    "profile": (np.array([0.0]), np.array([1.0 + 0j]))}
    rec, info = pinned_frame(sc, desc, frame_kwargs)
    if rec["FP_Q6"] != -64:
        raise ValueError("FP_Q6 %d, not -64" % rec["FP_Q6"])
    sc.note("anchor 0, FP_Q6 -64")
    sc.run_job(desc, frame_kwargs)

    # Search THR_MIN for a recorded FP_Q6 that changes with the sign of the initial term.
    # A change of the 1/1024 fraction alone can round to the same FP_Q6 and TS_Q6.
    desc = dict(desc, FP_SHIFT=8, PLACE_LAG=124, PRE_OFFSET=24, EARLY_SPAN=4,
                MET_ADDR=MET_BASE + 0x1000, SEED=0x78000, TAG=0x5401)
    frame_kwargs = {"snr_db": 10.0, "path_lag": 100.0}
    rec, info = pinned_frame(sc, desc, frame_kwargs)
    used = info["used"]
    cir_i = core.correlate(info["y_i"], info["pos"][used], info["pol"][used], desc["WINDOW"])
    cir_q = core.correlate(info["y_q"], info["pos"][used], info["pol"][used], desc["WINDOW"])
    top = int(info["fp"]["energy"][info["fp"]["PEAK_LAG"]])
    for thr in np.linspace(top // 2, top - 1, 4000).astype(np.int64):
        trial = dict(desc, THR_MIN=int(thr))
        fpr = core.first_path(cir_i, cir_q, trial, sc.tpl0, sc.tpl1)
        if not fpr["NO_PATH"] and fpr["FP_Q6"] != flipped_fp_q6(fpr, sc.tpl0, sc.tpl1):
            break
    else:
        raise ValueError("no THR_MIN makes the initial term change FP_Q6")
    sc.note("THR_MIN %d: NUM %d, DEN %d, fraction %d and FP_Q6 %d, %d and %d with the initial "
            "term reversed" % (thr, fpr["NUM"], fpr["DEN"], fpr["FRAC"], fpr["FP_Q6"],
                               flipped_fraction(fpr, sc.tpl0, sc.tpl1),
                               flipped_fp_q6(fpr, sc.tpl0, sc.tpl1)))
    sc.run_job(dict(desc, THR_MIN=int(thr)), frame_kwargs)


@scenario("thr_zero")
def _thr_zero(sc):
    """THR_MIN of zero over an all-zero noise floor, with and without the peak term."""
    sc.setup()
    single = (np.array([0.0]), np.array([1.0 + 0j]))
    for k, pk_log2 in enumerate((0, 4)):
        desc = default_desc(SPACING=2, WINDOW=256, SEG_LEN0=128, FP_SHIFT=2, DC_EN=0, NF_LOG2=3,
                            MF_SHIFT=2, STS_OFFSET=64, THR_MIN=0, PK_LOG2=pk_log2, SB_SPAN=31,
                            PLACE_LAG=120, MET_EN=1, MET_ADDR=MET_BASE + 0x1000 * k,
                            SEED=0x80000 * (k + 1), TAG=0x5500 + k)

        # Find a path lag whose floor lags hold exactly zero
        for lag in range(100, 132):
            frame_kwargs = {"noise_sigma": 0.0, "dc": (0.0, 0.0), "amplitude": 20.0,
                            "profile": single, "path_lag": float(lag)}
            rec, info = replayed_frame(sc, desc, frame_kwargs)
            if rec["STATUS"] == fd.ST_OK and info["fp"]["FLOOR_FULL"] == 0:
                break
        else:
            raise ValueError("no path lag gives an all-zero floor")

        # Put the first path inside the checked lags
        desc["PLACE_LAG"] = info["fp"]["L"]
        rec, info = pinned_frame(sc, desc, frame_kwargs)
        if (info["fp"]["THR_FULL"] == 0) != (pk_log2 == 0):
            raise ValueError("THR %d at PK_LOG2 %d" % (info["fp"]["THR_FULL"], pk_log2))

        # Confirm that the peak term moves the first path of this frame
        if pk_log2:
            _, bare = replayed_frame(sc, dict(desc, PK_LOG2=0), frame_kwargs)
            if bare["fp"]["L"] >= info["fp"]["L"]:
                raise ValueError("PK_LOG2 %d does not move the first path" % pk_log2)
            sc.note("first path %d at PK_LOG2 0" % bare["fp"]["L"])
        sc.note("PK_LOG2 %d: FLOOR 0, THR %d, first path %d, peak %d, FP_Q6 %d" % (
            pk_log2, info["fp"]["THR_FULL"], info["fp"]["L"], info["fp"]["PEAK_LAG"],
            rec["FP_Q6"]))
        sc.run_job(desc, frame_kwargs)


# Place by segment 1 when its last pulse falls in entry 0 of the correlator's
# 128-entry pulse table. The table is read at entry 0 in every cycle that
# issues no task, so the write-back flag of that pulse is on the task path
# through most of the placement pass.
@scenario("place_seg1_entry0")
def _place_seg1_entry0(sc):
    """Segment 1 of 129 and 257 pulses under previous-segment placement."""
    sc.setup()
    cases = (
        (1, 512, (129, 127), 5.0),
        (2, 1024, (257, 128), 0.0),
    )
    for k, (spacing, window, lengths, snr_db) in enumerate(cases):
        desc = default_desc(SPACING=spacing, NSEG=1, WINDOW=window, PLACE=1,
                            SEG_LEN0=lengths[0], SEG_LEN1=lengths[1], GAP0=24,
                            FP_SHIFT=auto_fp_shift(lengths[1]), MET_EN=1,
                            MET_ADDR=MET_BASE + 0x1000 * k, SEED=0x90000 * (k + 1),
                            TAG=0x5600 + k)
        frame_kwargs = {"snr_db": snr_db, "path_lag": 150.0}
        rec, info = pinned_frame(sc, desc, frame_kwargs)
        sc.note("segment 1 of %d pulses, last pulse in table entry %d, checker base %d" % (
            lengths[0], (lengths[0] - 1) % 128, info["base"]))
        sc.run_job(desc, frame_kwargs)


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
