"""Verify scenarios for jobs that end at or after their binding."""

import numpy as np

from dv.model import channel, verify
from dv.model import fields as fd
from dv.model.vectors import (BIND_OFFSETS, RING_BASE, SAT_JOBS, clip_samples, commit_tables,
                              end_offset, sat_bounds, table_checks, table_set, write_end)
from dv.model.verify_vectors import auto_fp_shift, scenario, verify_desc

# Idle cycles ahead of the beat that holds EARLIEST, so that a write can be timed
# before it is offered
BIND_LEAD = 12


def bind_capture(sc, job, pre, count):
    """Samples from pre before EARLIEST, count long, and the index among the data beats
    of the beat that holds EARLIEST."""
    x_i, x_q, _ = sc.frame(job.desc, pre, 0, snr_db=5.0)
    x_i = x_i[:count].copy()
    x_q = x_q[:count].copy()
    bind = pre // verify.SAMPLES_PER_BEAT
    return x_i, x_q, bind


def add_bound_capture(sc, job, x_i, x_q, pre, bind, lead=1, no_stall=0):
    """Add the capture, flag the beat that holds EARLIEST and the no_stall beats from it,
    and leave the model's position past the capture."""
    beats = sc.add(verify.capture(job.desc["EARLIEST"] - pre, x_i, x_q))
    first = beats[1 + bind]
    first.flags |= verify.FLAG_BIND
    first.gap = lead
    for beat in beats[1 + bind:1 + bind + no_stall]:
        beat.flags |= verify.FLAG_NO_STALL
    sc.model.index = len(sc.beats)
    sc.model.open = False
    sc.flush()


@scenario("abort_sat")
def _abort_sat(sc):
    """Bound jobs at full rate with a saturated sample every 3 to 6 samples, ended by
    CTRL.ABORT or by a zeroize of their slot 140 to 989 cycles after the beat that holds
    EARLIEST, each followed by a job that runs. CNT_SAT must rise by the record's
    SAT_CNT."""
    sc.setup(key_slots=(0, 1))
    sc.set_gaps("full")
    cut = verify_desc(WINDOW=256, SEG_LEN0=256, FP_SHIFT=auto_fp_shift(256))
    after = verify_desc(WINDOW=256, SEG_LEN0=128, FP_SHIFT=0)
    earliest = 0x200000
    seed = 0x1000
    for k in range(SAT_JOBS):
        zeroize = k % 2 == 1
        slot = int(zeroize)
        offset = end_offset(k)
        sc.note("job %d, %s %d cycles after the beat holding EARLIEST" % (
            k, "zeroize of its slot" if zeroize else "abort", offset))

        # Capture cut short past the end, with the saturated samples
        sc.keep("sat_before", fd.A_CNT_SAT)
        job = sc.push_job(dict(cut, SLOT=slot, TAG=0x6100 + k, SEED=seed, EARLIEST=earliest))
        seed += 0x10
        if not job.armed:
            raise ValueError("job %d does not arm" % k)
        pre = 8 + k % 4
        beats = (offset + 200) // 2
        x_i, x_q, bind = bind_capture(sc, job, pre, 4 * (pre // 4 + beats))
        saturated = clip_samples(sc.rng, x_i, x_q, pre, len(x_i) - 1)
        saturated[:pre] = False
        arrival = 2 * (np.arange(len(x_i)) // verify.SAMPLES_PER_BEAT - bind)
        least, most = sat_bounds(saturated, arrival, offset)
        add_bound_capture(sc, job, x_i, x_q, pre, bind, no_stall=offset // 2)
        sc.wait_bind("bind")

        # End the job at its offset from the beat
        status = write_end(sc, "zeroize" if zeroize else "abort", slot,
                           lambda addr, data: sc.timed_write("end", "$bind", offset, addr, data))
        sc.check("$end", "ge", "$push", 150)
        sc.check("$end", "le", "$push", 1050)

        # Compare the record, and SAT_CNT with the rise of CNT_SAT and the samples sent
        job.record = {"SEQ": job.seq, "STATUS": status, "TAG": job.desc["TAG"],
                      "FRAME_TS": earliest, "STROBES": 0}
        sc.expect_cut_record(job)
        sc.check("$sat_cnt", "ge", least)
        sc.check("$sat_cnt", "le", most)
        sc.write(fd.A_IRQ_STATUS, 0x1F)

        # Run the next job on the same slot, with a new key after a zeroize
        if zeroize:
            sc.poll(fd.A_KEY_STATUS, 1 << 16, 0)
            sc.load_key(slot)
        sc.simple_job(dict(after, SLOT=slot, TAG=0x6200 + k, SEED=seed,
                           EARLIEST=earliest + 0x8000))
        seed += 0x10
        earliest += 0x10000
        sc.release_ring()
    sc.read(fd.A_CNT_FRAMES, 2 * SAT_JOBS)


@scenario("abort_bind")
def _abort_bind(sc):
    """New MF taps and fit templates committed before each job, CTRL.ABORT taken from 4
    cycles before to 8 cycles after the beat that holds EARLIEST, then a job that needs
    the same generations. Whether the aborted job bound is read from its record, and
    CNT_FRAMES and the table generations must agree with it."""
    sc.setup()
    sc.set_gaps("full")
    tpl0, tpl1 = channel.fit_templates()
    for k in range(8):
        sc.write(fd.A_FP_TPL0 + 4 * k, tpl0[k] & 0xFF)
        sc.write(fd.A_FP_TPL1 + 4 * k, tpl1[k] & 0xFF)
    sc.write(fd.A_FP_COMMIT, 1)
    desc = verify_desc(WINDOW=256, SEG_LEN0=128, FP_SHIFT=0)
    sc.note("first job, on generation 1")
    sc.simple_job(dict(desc, TAG=0x6300, SEED=0x100, EARLIEST=0x100000))
    sc.read(fd.A_MF_COMMIT, 0x011, 0x3FF)
    sc.read(fd.A_FP_COMMIT, 0x011, 0x3FF)
    generation = 1
    seed = 0x200
    earliest = 0x200000
    for k, offset in enumerate(BIND_OFFSETS):
        old = generation
        generation = (generation + 1) & 0xF
        sc.note("generation %d, abort %d cycles from the beat holding EARLIEST" % (
            generation, offset))

        # Commit the new sets, which wait for the next job
        taps, tpl0, tpl1 = table_set(sc.rng, sc.block.taps, sc.block.tpl0)
        commit_tables(sc, taps, tpl0, tpl1)
        waiting = old | generation << 4 | 1 << 8
        sc.read(fd.A_MF_COMMIT, waiting, 0x3FF)
        sc.read(fd.A_FP_COMMIT, waiting, 0x3FF)

        # Abort the job at its offset from the beat, on a capture with no saturated
        # sample in the span
        sc.keep("frames_before", fd.A_CNT_FRAMES)
        job = sc.push_job(dict(desc, TAG=0x6310 + k, SEED=seed, EARLIEST=earliest))
        seed += 0x10
        if not job.armed:
            raise ValueError("job %d does not arm" % k)
        pre = 8 + k % 4
        x_i, x_q, bind = bind_capture(sc, job, pre, pre + 64)
        x_i[pre:] = np.clip(x_i[pre:], -127, 126)
        x_q[pre:] = np.clip(x_q[pre:], -127, 126)
        # The armed port is ready for the beat after the idle cycles, so an abort taken
        # from its offer on must find it taken as offered. An earlier abort may end the
        # job first, and the port can then hold the rest of the capture back.
        add_bound_capture(sc, job, x_i, x_q, pre, bind, lead=BIND_LEAD,
                          no_stall=int(offset >= 0))
        sc.wait_bind("bind")
        write_end(sc, "abort", 0,
                  lambda addr, data: sc.timed_write("end", "$bind", offset, addr, data))

        # Take the decision from the record: FRAME_TS when bound, only SEQ, STATUS and TAG
        # when not
        slot = sc.next_record()
        sc.keep_word("bound", RING_BASE + 64 * slot + 8, 0, 48)
        bound = {"SEQ": job.seq, "STATUS": fd.ST_ABORTED, "TAG": job.desc["TAG"],
                 "FRAME_TS": earliest, "STROBES": 0, "SAT_CNT": 0}
        unbound = {"SEQ": job.seq, "STATUS": fd.ST_ABORTED, "TAG": job.desc["TAG"]}
        for record, when in ((bound, "$bound"), (unbound, "!$bound")):
            sc.expect(sc.ring_words(record, slot), when=when)

        # Check that the counters and tables follow the same decision
        sc.keep("frames_after", fd.A_CNT_FRAMES)
        sc.check("$frames_after", "eq", "$frames_before", 1, "$bound")
        sc.check("$frames_after", "eq", "$frames_before", 0, "!$bound")
        sc.read(fd.A_CNT_IGNORED, 0)
        table_checks(sc, old, generation)
        sc.write(fd.A_IRQ_STATUS, 0x1F)

        # Hold the sets until the next job binds, which then runs on them bit-exact
        follow = sc.push_job(dict(desc, TAG=0x6320 + k, SEED=seed, EARLIEST=earliest + 0x8000))
        seed += 0x10
        if not follow.armed:
            raise ValueError("job after abort %d does not arm" % k)
        sc.poll(fd.A_STATUS, fd.STATUS_ARMED, fd.STATUS_ARMED)
        table_checks(sc, old, generation)
        sc.taps = sc.block.taps = taps
        sc.block.tpl0, sc.block.tpl1 = tpl0, tpl1
        x_i, x_q, _ = sc.frame(follow.desc, 13, 9, snr_db=5.0)
        sc.add(verify.capture(follow.desc["EARLIEST"] - 13, x_i, x_q))
        if sc.resolve(follow).status != fd.ST_OK:
            raise ValueError("job after abort %d does not run" % k)
        sc.flush()
        sc.expect_record(follow)
        sc.write(fd.A_IRQ_STATUS, 0x1F)
        swapped = generation | generation << 4
        sc.read(fd.A_MF_COMMIT, swapped, 0x3FF)
        sc.read(fd.A_FP_COMMIT, swapped, 0x3FF)
        earliest += 0x10000
