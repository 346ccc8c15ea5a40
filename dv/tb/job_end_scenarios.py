"""Inline scenarios for jobs that end at or after their binding."""

import numpy as np

from dv.model import fields as fd
from dv.model.vectors import (BIND_OFFSETS, MASK64, RING_BASE, SAT_JOBS, auto_fp_shift,
                              clip_samples, commit_tables, default_desc, end_offset, quiet_frame,
                              sat_bounds, scenario, table_checks, table_set, write_end)

SAT_FIELD = 0xFFFF << 48


@scenario("abort_sat")
def _abort_sat(sc):
    """Bound jobs with a saturated sample every 3 to 6 samples, ended by CTRL.ABORT or by
    a zeroize of their slot 140 to 989 cycles after the frame-start edge, each followed
    by a job that runs. CNT_SAT must rise by the record's SAT_CNT."""
    sc.setup(key_slots=(0, 1))
    cut = default_desc(WINDOW=256, SEG_LEN0=256, FP_SHIFT=auto_fp_shift(256))
    after = default_desc(WINDOW=256, SEG_LEN0=128, FP_SHIFT=0)
    seed = 0x1000
    for k in range(SAT_JOBS):
        zeroize = k % 2 == 1
        slot = int(zeroize)
        offset = end_offset(k)
        sc.note("job %d, %s %d cycles after the frame-start edge" % (
            k, "zeroize of its slot" if zeroize else "abort", offset))

        # Frame cut short past the end, with the saturated samples
        sc.keep("sat_before", fd.A_CNT_SAT)
        job = sc.push(dict(cut, SLOT=slot, TAG=0x5100 + k, SEED=seed))
        seed += 0x10
        if not sc.start(job):
            raise ValueError("job %d does not arm" % k)
        frame = sc.frame_samples(job.desc, snr_db=5.0)
        length = 2 * (offset + 200)
        x_i = frame.x_i[:length].copy()
        x_q = frame.x_q[:length].copy()
        saturated = clip_samples(sc.rng, x_i, x_q, 0, length - 1)
        least, most = sat_bounds(saturated, np.arange(length) // 2, offset)
        sc.poll(fd.A_STATUS, fd.STATUS_ARMED, fd.STATUS_ARMED)
        index = sc.start_frame(x_i, x_q, "R", 16)

        # End the job at its offset from the edge
        status = write_end(sc, "zeroize" if zeroize else "abort", slot,
                           lambda addr, data: sc.timed_write("end", "$edge", offset, addr, data))
        sc.check("$end", "ge", "$push", 150)
        sc.check("$end", "le", "$push", 1050)

        # Compare the record with SAT_CNT apart, then SAT_CNT with the rise of CNT_SAT
        job.record = {"SEQ": job.seq, "STATUS": status, "TAG": job.desc["TAG"],
                      "FRAME_TS": 0, "STROBES": 0}
        ring_slot = sc.next_slot()
        sc.poll(fd.A_CNT_RECORDS, 0xFFFFFFFF, sc.records)
        words = sc.record_words(job, ring_slot)
        addr, beat, _, kind = words[6]
        words[6] = (addr, beat, MASK64 ^ SAT_FIELD, kind)
        sc.expect(words, index)
        sc.keep_word("sat_cnt", RING_BASE + 64 * ring_slot + 48, 48, 16)
        sc.keep("sat_after", fd.A_CNT_SAT)
        sc.check("$sat_after", "eq", "$sat_before", "$sat_cnt")
        sc.check("$sat_cnt", "ge", least)
        sc.check("$sat_cnt", "le", most)

        # Run the next job on the same slot, with a new key after a zeroize
        if zeroize:
            sc.poll(fd.A_KEY_STATUS, 1 << 16, 0)
            sc.load_key(slot)
        sc.run_job(dict(after, SLOT=slot, TAG=0x5200 + k, SEED=seed), {"snr_db": 5.0})
        seed += 0x10
        sc.release_ring()
    sc.read(fd.A_CNT_FRAMES, 2 * SAT_JOBS)


@scenario("abort_bind")
def _abort_bind(sc):
    """New MF taps and fit templates committed before each job, CTRL.ABORT taken from 4
    cycles before to 8 cycles after the job's frame-start edge, then a job that needs the
    same generation. Whether the aborted job bound is read from its record, and
    CNT_FRAMES, CNT_IGNORED and the table generations must agree with it."""
    sc.setup()
    desc = default_desc(WINDOW=256, SEG_LEN0=128, FP_SHIFT=0)
    sc.note("first job, on generation 1")
    sc.run_job(dict(desc, TAG=0x5300, SEED=0x100), {"snr_db": 5.0})
    sc.read(fd.A_MF_COMMIT, 0x011, 0x3FF)
    sc.read(fd.A_FP_COMMIT, 0x011, 0x3FF)
    generation = 1
    seed = 0x200
    for k, offset in enumerate(BIND_OFFSETS):
        old = generation
        generation = (generation + 1) & 0xF
        sc.note("generation %d, abort %d cycles from the frame-start edge" % (generation,
                                                                            offset))

        # Commit the new sets, which wait for the next job
        taps, tpl0, tpl1 = table_set(sc.rng, sc.block.taps, sc.block.tpl0)
        commit_tables(sc, taps, tpl0, tpl1)
        waiting = old | generation << 4 | 1 << 8
        sc.read(fd.A_MF_COMMIT, waiting, 0x3FF)
        sc.read(fd.A_FP_COMMIT, waiting, 0x3FF)

        # Abort the job at its offset from the edge
        sc.keep("frames_before", fd.A_CNT_FRAMES)
        sc.keep("ignored_before", fd.A_CNT_IGNORED)
        job = sc.push(dict(desc, TAG=0x5310 + k, SEED=seed))
        seed += 0x10
        if not sc.start(job):
            raise ValueError("job %d does not arm" % k)
        frame = quiet_frame(sc, job.desc, snr_db=5.0)
        sc.poll(fd.A_STATUS, fd.STATUS_ARMED, fd.STATUS_ARMED)
        index = sc.start_frame(frame.x_i[:400], frame.x_q[:400], "R", 16)
        write_end(sc, "abort", 0,
                  lambda addr, data: sc.timed_write("end", "$edge", offset, addr, data))

        # Take the decision from the record: FRAME_TS when bound, only SEQ, STATUS and TAG
        # when not
        job.record = {"SEQ": job.seq, "STATUS": fd.ST_ABORTED, "TAG": job.desc["TAG"],
                      "FRAME_TS": 0, "STROBES": 0, "SAT_CNT": 0}
        ring_slot = sc.next_slot()
        sc.poll(fd.A_CNT_RECORDS, 0xFFFFFFFF, sc.records)
        sc.keep_word("bound", RING_BASE + 64 * ring_slot + 8, 0, 48)
        sc.expect(sc.record_words(job, ring_slot), index, "$bound")
        sc.expect(sc.record_words(job, ring_slot, frame_bound=False), -1, "!$bound")

        # Check that the counters and tables follow the same decision
        sc.keep("frames_after", fd.A_CNT_FRAMES)
        sc.keep("ignored_after", fd.A_CNT_IGNORED)
        sc.check("$frames_after", "eq", "$frames_before", 1, "$bound")
        sc.check("$frames_after", "eq", "$frames_before", 0, "!$bound")
        sc.check("$ignored_after", "eq", "$ignored_before", 0, "$bound")
        sc.check("$ignored_after", "eq", "$ignored_before", 1, "!$bound")
        table_checks(sc, old, generation)

        # Hold the sets until the next job binds, which then runs on them bit-exact
        follow = sc.push(dict(desc, TAG=0x5320 + k, SEED=seed))
        seed += 0x10
        if not sc.start(follow):
            raise ValueError("job after abort %d does not arm" % k)
        sc.poll(fd.A_STATUS, fd.STATUS_ARMED, fd.STATUS_ARMED)
        table_checks(sc, old, generation)
        sc.write(fd.A_IRQ_STATUS, 0x1F)
        sc.block.taps, sc.block.tpl0, sc.block.tpl1 = taps, tpl0, tpl1
        sc.play(follow, {"snr_db": 5.0})
        swapped = generation | generation << 4
        sc.read(fd.A_MF_COMMIT, swapped, 0x3FF)
        sc.read(fd.A_FP_COMMIT, swapped, 0x3FF)
