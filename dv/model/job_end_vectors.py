"""Job-end scenarios of both builds"""

import numpy as np

from . import fields as fd
from . import span_vectors, verify, verify_vectors
from .jobs import Job
from .vectors import MET_BASE, auto_fp_shift, default_desc, quiet_frame, scenario, write_end

# Frame-start edge of an inline job, in cycles after its push
FRAME_DELAY = 48

# STATUS queued jobs, ARMED, RUNNING and DMA_BUSY
STATUS_BUSY = 0x3F

# A zeroize takes effect within 16 cycles of its handshake and VERDICT is set
# by the third cycle after the record's hand-over, so a zeroize taken 20 cycles
# or more ahead of the VERDICT interrupt that the job would raise must end it.
# The specification gives no such bound for an abort, and the tests hold an
# abort to the same one.
END_LEAD = 20

# Span words of the alias engine case
ALIAS_WORDS = {30: 0x76949327, 31: 0x02450349}

# Stream samples before EARLIEST and after the span in a verify capture
PRE = 6
TAIL = 10


def end_job(sc, kind, ref, offset):
    """Write the end command of the job on slot 0 in a cycle set from the push or from
    the kept irq rise, and return the status of its record."""
    status = write_end(sc, kind, 0, lambda addr, data: sc.write_at(ref, offset, addr, data))
    if kind == "zeroize":
        sc.poll(fd.A_KEY_STATUS, 0x100FF, 0)
    return status


def ended_record(job, status, frame_ts):
    """Record of a bound job that an abort or a zeroize ends: the identity, FRAME_TS,
    no strobe, and SAT_CNT of a frame with no saturated sample."""
    ended = Job(job.seq, job.desc)
    ended.record = {"SEQ": job.seq, "STATUS": status, "TAG": job.desc["TAG"],
                    "FRAME_TS": frame_ts}
    return ended


def check_reference(text, job, span):
    """The reference job must reach its verdict with the checker, and the span check
    must run when it is on."""
    record = job.record
    if record["STATUS"] != fd.ST_OK or record["REASON"] >> fd.RSN_OUTSIDE & 1:
        raise ValueError("%s: the model gives %s" % (text, span_vectors.reason_text(record)))
    if record["SAT_CNT"]:
        raise ValueError("%s: %d saturated samples in the span" % (text, record["SAT_CNT"]))
    if bool(span) != (len(job.metrics) > 128):
        raise ValueError("%s: %d metrics beats" % (text, len(job.metrics)))


def chk_done_desc(sc, span, verify_build=False, **fields):
    """W = 256, one segment of 96 pulses at spacing 8, the span check on at depth 0 or off."""
    make = verify_vectors.verify_desc if verify_build else default_desc
    desc = make(SPACING=1, WINDOW=256, SEG_LEN0=96, FP_SHIFT=auto_fp_shift(96), MET_EN=1,
                MET_ADDR=MET_BASE, **fields)
    if span:
        desc.update(span_vectors.policy_span(desc, sc.taps, verify_build))
        desc["ALIAS_DEPTH"] = 0
    else:
        desc["SPAN_EN"] = 0
    return desc


# Inline build

def inline_start(sc, desc, frame):
    """Push a job and replay its frame FRAME_DELAY cycles after the push."""
    sc.write(fd.A_IRQ_STATUS, 0x1F)
    sc.irq_pending = False
    job = sc.push(desc)
    if not sc.start(job):
        raise ValueError("tag %04x does not arm" % desc["TAG"])
    sc.block.run(job, frame.x_i, frame.x_q)
    sc.poll(fd.A_STATUS, fd.STATUS_ARMED, fd.STATUS_ARMED)
    index = sc.start_frame(frame.x_i, frame.x_q, "P", FRAME_DELAY)
    sc.label(index, job.desc, job.info, job.record)
    return job, index


def inline_reference(sc, text, desc, frame):
    """Run the job to its verdict and keep the cycle of its VERDICT interrupt."""
    sc.note("%s: reference job" % text)
    job, index = inline_start(sc, desc, frame)
    check_reference(text, job, desc["SPAN_EN"])
    sc.mark_irq()
    slot = sc.next_slot()
    sc.poll(fd.A_CNT_RECORDS, 0xFFFFFFFF, sc.records)
    words = sc.record_words(job, slot)
    sc.wait_write(desc["MET_ADDR"] + 8 * len(job.metrics))
    words += sc.block_words(desc["MET_ADDR"], job.metrics, job.seq)
    sc.expect(words, index)


def inline_ended(sc, kind, desc, frame, ref, offset, key):
    """Replay the reference job, end it in the given cycle and accept the record the
    end gives, or the full result when the end came too late."""
    sc.load_key(0, key)
    job, index = inline_start(sc, desc, frame)
    status = end_job(sc, kind, ref, offset)
    slot = sc.next_slot()
    sc.poll(fd.A_CNT_RECORDS, 0xFFFFFFFF, sc.records)
    full = sc.record_words(job, slot)
    full += sc.block_words(desc["MET_ADDR"], job.metrics, job.seq)
    cut = sc.record_words(ended_record(job, status, 0), slot)
    sc.poll(fd.A_STATUS, STATUS_BUSY, 0)
    sc.expect_either(full, cut, index, END_LEAD)
    sc.release_ring()


def inline_next(sc, desc, key, text):
    """A job on a fresh frame after the ended ones, bit-exact."""
    sc.note(text)
    sc.load_key(0, key)
    sc.run_job(desc, {"snr_db": 5.0, "path_lag": 100.0})


def sweep_offsets(kind, sweep):
    """Cycles of the end from the VERDICT interrupt: around the checker's done, or
    over its evaluation up to the done sweep."""
    if sweep == "eval":
        return range(-400, -16) if kind == "abort" else range(-400, -28)
    return range(-16, 0) if kind == "abort" else range(-28, 0)


def inline_chk_done(sc, kind, sweep="done"):
    span_vectors.confine_taps(sc)
    sc.setup()
    key = sc.block.keys.keys[0]
    jobs = 0
    offsets = sweep_offsets(kind, sweep)
    for group, span in enumerate((1, 0)):
        text = "span check on at depth 0" if span else "span check off"
        desc = chk_done_desc(sc, span, SEED=0x3C000 + 0x1000 * group,
                             TAG=0x7800 + 0x200 * group)
        frame = quiet_frame(sc, desc, snr_db=5.0, path_lag=100.0)
        inline_reference(sc, text, dict(desc, MET_ADDR=MET_BASE + 0x1000 * jobs), frame)
        jobs += 1
        for k, offset in enumerate(offsets):
            sc.note("%s: %s %d cycles from the VERDICT interrupt" % (text, kind, offset))
            inline_ended(sc, kind, dict(desc, TAG=desc["TAG"] + k + 1,
                                        MET_ADDR=MET_BASE + 0x1000 * jobs),
                         frame, "H", offset, key)
            jobs += 1
        inline_next(sc, dict(desc, TAG=desc["TAG"] + 0x1FF, SEED=desc["SEED"] + 0x100,
                             MET_ADDR=MET_BASE + 0x1000 * jobs), key,
                    "%s: next job on another frame" % text)
        jobs += 1


@scenario("abort_chk_done")
def _abort_chk_done(sc):
    """CTRL.ABORT in each cycle from 16 before the VERDICT interrupt, as the checker
    finishes, with the span check on at depth 0 and off."""
    inline_chk_done(sc, "abort")


@scenario("zeroize_chk_done")
def _zeroize_chk_done(sc):
    """KEY_CMD.ZEROIZE of the job's slot in each cycle from 28 before the VERDICT
    interrupt, with the span check on at depth 0 and off."""
    inline_chk_done(sc, "zeroize")


@scenario("abort_chk_eval")
def _abort_chk_eval(sc):
    """CTRL.ABORT in each cycle from 400 to 17 before the VERDICT interrupt, over the
    checker's evaluation, with the span check on at depth 0 and off."""
    inline_chk_done(sc, "abort", "eval")


@scenario("zeroize_chk_eval")
def _zeroize_chk_eval(sc):
    """KEY_CMD.ZEROIZE of the job's slot in each cycle from 400 to 29 before the
    VERDICT interrupt, with the span check on at depth 0 and off."""
    inline_chk_done(sc, "zeroize", "eval")


def alias_desc(sc, change, **fields):
    """W = 256, one segment of 64 pulses at spacing 8, span words 30 and 31 of the
    alias engine case, then the fields of change."""
    desc = default_desc(SPACING=1, WINDOW=256, SEG_LEN0=64, FP_SHIFT=auto_fp_shift(64),
                        MET_EN=1, **fields)
    for name, (word, lsb, width, _) in fd.DESC_FIELDS.items():
        if word in ALIAS_WORDS:
            desc[name] = ALIAS_WORDS[word] >> lsb & ((1 << width) - 1)
    desc.update(change)
    if not fd.validate(desc, taps=sc.taps):
        raise ValueError("the alias engine descriptor is refused")
    return desc


def span_alias(sc, kind):
    span_vectors.confine_taps(sc)
    sc.setup()
    key = sc.block.keys.keys[0]
    jobs = 0
    cases = (
        ("ALIAS_DEPTH 2", {}, "P", range(1670, 1701)),
        ("ALIAS_DEPTH 0", {"ALIAS_DEPTH": 0}, "H", range(-140, -89)),
    )
    for group, (text, change, ref, offsets) in enumerate(cases):
        desc = alias_desc(sc, change, SEED=0x3D000 + 0x1000 * group,
                          TAG=0x7900 + 0x80 * group)
        frame = quiet_frame(sc, desc, snr_db=5.0, path_lag=100.0)
        inline_reference(sc, text, dict(desc, MET_ADDR=MET_BASE + 0x1000 * jobs), frame)
        jobs += 1
        for k, offset in enumerate(offsets):
            sc.note("%s: %s %d cycles from the %s" % (
                text, kind, offset, "push" if ref == "P" else "VERDICT interrupt"))
            inline_ended(sc, kind, dict(desc, TAG=desc["TAG"] + k + 1,
                                        MET_ADDR=MET_BASE + 0x1000 * jobs),
                         frame, ref, offset, key)
            jobs += 1
        inline_next(sc, dict(desc, TAG=desc["TAG"] + 0x7F, SEED=desc["SEED"] + 0x100,
                             MET_ADDR=MET_BASE + 0x1000 * jobs), key,
                    "%s: next job on another frame" % text)
        jobs += 1


@scenario("span_abort_alias")
def _span_abort_alias(sc):
    """CTRL.ABORT of a span job at depth 2 in each cycle from 1,670 to 1,700 after its
    push, and at depth 0 about 100 cycles before its VERDICT interrupt."""
    span_alias(sc, "abort")


@scenario("span_zeroize_alias")
def _span_zeroize_alias(sc):
    """KEY_CMD.ZEROIZE in the cycles of span_abort_alias."""
    span_alias(sc, "zeroize")


def ignored_depth(sc, k, depth, verify_build=False):
    """A valid job with SPAN_EN clear and ALIAS_DEPTH above 8, whose model results
    must be those of the same job with every span field cleared."""
    lengths = (64, 256, 1024)[k % 3]
    make = verify_vectors.verify_desc if verify_build else default_desc
    desc = make(SPACING=k % 2, WINDOW=256, SEG_LEN0=lengths, FP_SHIFT=auto_fp_shift(lengths),
                MET_EN=1, MET_ADDR=MET_BASE + 0x1000 * k, SEED=0x3E000 + 0x100 * k,
                TAG=0x7A00 + k)
    if verify_build:
        desc["EARLIEST"] = 0x400000 * (k + 1)
    fields = span_vectors.policy_span(desc, span_vectors.REACH_TAPS, verify_build)
    desc.update(fields, SPAN_EN=0, ALIAS_DEPTH=depth)
    if not fd.validate(desc, verify_build):
        raise ValueError("ALIAS_DEPTH %d with SPAN_EN clear is refused" % depth)
    bare = dict(desc, **{name: 0 for name in span_vectors.SPAN_FIELDS})
    return desc, bare


@scenario("span_off_depth")
def _span_off_depth(sc):
    """Valid jobs with SPAN_EN clear and ALIAS_DEPTH 9 to 15, the other span fields
    set, against the model with the span fields ignored."""
    sc.setup()
    for k, depth in enumerate(range(9, 16)):
        desc, bare = ignored_depth(sc, k, depth)
        kwargs = {"snr_db": 5.0, "path_lag": 100.0}
        check_ignored(sc, desc, bare, kwargs)
        sc.note("SPAN_EN clear, ALIAS_DEPTH %d, N %d" % (depth, desc["SEG_LEN0"]))
        sc.run_job(desc, kwargs)


def check_ignored(sc, desc, bare, kwargs):
    """The model gives the same record and metrics with the span fields cleared."""
    state = sc.rng.bit_generator.state
    frame = sc.frame_samples(desc, **kwargs)
    sc.rng.bit_generator.state = state
    results = []
    for fields in (desc, bare):
        job = Job(0, fd.unpack_desc(fd.pack_desc(fields)))
        sc.block.run(job, frame.x_i, frame.x_q)
        results.append((job.record, job.metrics))
    if results[0] != results[1]:
        raise ValueError("tag %04x: the span fields change the model results" % desc["TAG"])


# Verify build

def verify_start(sc, desc, x_i, x_q):
    """Queue a capture of the frame, push the job and run the stream model over it.
    The capture of the job before must have drained, or the late start of this one
    could move its binding past the end request."""
    sc.stream_drain()
    sc.write(fd.A_IRQ_STATUS, 0x1F)
    sc.add(verify.capture(desc["EARLIEST"] - PRE, x_i, x_q))
    sc.flush()
    job = sc.push_job(desc)
    if not job.armed:
        raise ValueError("tag %04x does not arm" % desc["TAG"])
    out = sc.resolve(job)
    if out.status != fd.ST_OK:
        raise ValueError("tag %04x: stream status %d" % (desc["TAG"], out.status))
    return job


def verify_ended(sc, kind, desc, x_i, x_q, ref, offset, key):
    sc.load_key(0, key)
    job = verify_start(sc, desc, x_i, x_q)
    status = end_job(sc, kind, ref, offset)
    slot = sc.next_record()
    full = sc.ring_words(job.record, slot)
    full += sc.block_words(job.desc["MET_ADDR"], job.metrics, job.seq)
    cut = sc.ring_words(ended_record(job, status, desc["EARLIEST"]).record, slot)
    sc.poll(fd.A_STATUS, STATUS_BUSY, 0)
    sc.expect_either(full, cut, lead=END_LEAD)
    sc.release_ring()


def verify_chk_done(sc, kind, sweep="done"):
    span_vectors.confine_taps(sc)
    sc.setup()
    sc.set_gaps("full")
    key = sc.block.keys.keys[0]
    offsets = sweep_offsets(kind, sweep)
    for group, span in enumerate((1, 0)):
        text = "span check on" if span else "span check off"
        desc = chk_done_desc(sc, span, verify_build=True, SEED=0x3C000 + 0x1000 * group,
                             TAG=0x7800 + 0x200 * group, EARLIEST=0x500000 + 0x100000 * group)
        if not fd.validate(desc, True, sc.taps):
            raise ValueError("%s: the descriptor is refused" % text)
        x_i, x_q, _ = sc.frame(desc, PRE, TAIL, snr_db=5.0, path_lag=100.0)

        sc.note("%s: reference job" % text)
        job = verify_start(sc, desc, x_i, x_q)
        check_reference(text, job, span)
        sc.mark_irq()
        sc.expect_record(job)
        for k, offset in enumerate(offsets):
            sc.note("%s: %s %d cycles from the VERDICT interrupt" % (text, kind, offset))
            verify_ended(sc, kind, dict(desc, TAG=desc["TAG"] + k + 1), x_i, x_q, "H", offset,
                         key)

        sc.note("%s: next job on another frame" % text)
        sc.load_key(0, key)
        sc.write(fd.A_IRQ_STATUS, 0x1F)
        sc.simple_job(dict(desc, TAG=desc["TAG"] + 0x1FF, SEED=desc["SEED"] + 0x100,
                           EARLIEST=desc["EARLIEST"] + 0x80000),
                      {"snr_db": 5.0, "path_lag": 100.0})


@verify_vectors.scenario("abort_chk_done")
def _verify_abort_chk_done(sc):
    """CTRL.ABORT in each cycle from 16 before the VERDICT interrupt, as the checker
    finishes, with the span check on and off."""
    verify_chk_done(sc, "abort")


@verify_vectors.scenario("zeroize_chk_done")
def _verify_zeroize_chk_done(sc):
    """KEY_CMD.ZEROIZE of the job's slot in each cycle from 28 before the VERDICT
    interrupt, with the span check on and off."""
    verify_chk_done(sc, "zeroize")


@verify_vectors.scenario("abort_chk_eval")
def _verify_abort_chk_eval(sc):
    """CTRL.ABORT in each cycle from 400 to 17 before the VERDICT interrupt, over the
    checker's evaluation, with the span check on and off."""
    verify_chk_done(sc, "abort", "eval")


@verify_vectors.scenario("zeroize_chk_eval")
def _verify_zeroize_chk_eval(sc):
    """KEY_CMD.ZEROIZE of the job's slot in each cycle from 400 to 29 before the
    VERDICT interrupt, with the span check on and off."""
    verify_chk_done(sc, "zeroize", "eval")


@verify_vectors.scenario("span_off_depth")
def _verify_span_off_depth(sc):
    """Valid jobs with SPAN_EN clear and ALIAS_DEPTH 9 to 15, against the model with the
    span fields ignored."""
    sc.setup()
    sc.set_gaps("random")
    for k, depth in enumerate(range(9, 16)):
        desc, bare = ignored_depth(sc, k, depth, verify_build=True)
        sc.note("SPAN_EN clear, ALIAS_DEPTH %d, N %d" % (depth, desc["SEG_LEN0"]))
        job = sc.simple_job(desc, {"snr_db": 5.0, "path_lag": 100.0})
        twin = verify_twin(sc, job, bare)
        if (twin.record, twin.metrics) != (job.record, job.metrics):
            raise ValueError("tag %04x: the span fields change the model results" % desc["TAG"])


def verify_twin(sc, job, bare):
    """Verify model results of the job's own samples under the descriptor without
    span fields."""
    key = sc.block.keys.keys[bare["SLOT"]]
    packed = fd.unpack_desc(fd.pack_desc(dict(bare, MET_ADDR=job.desc["MET_ADDR"])))
    twin = Job(job.seq, packed)
    out = job.outcome
    twin.record, twin.metrics, _ = verify.run_job(packed, key, sc.taps, np.array(out.x_i),
                                                  np.array(out.x_q), job.seq)
    return twin
