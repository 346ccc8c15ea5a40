"""Verify span check scenarios"""

import math

import numpy as np

from . import channel, core, rates, vectors, verify
from . import fields as fd
from .jobs import Block
from .span_vectors import (EXPL_NAMES, HUGE_LIMIT, REACH_TAPS, SINGLE, SPAN_BITS,
                           confine_taps, confined_attack, host_job, reason_text, require_bits,
                           span_beats_text)
from .verify_vectors import scenario, verify_desc
from .vectors import MET_BASE, auto_fp_shift


def verify_job(spacing, lengths, window=512, place_lag=108, **fields):
    """Verify job with its metrics block on; push_job moves the block to a region of
    its own for every sequence number."""
    segments = {"SEG_LEN%d" % k: v for k, v in enumerate(lengths)}
    segments["MET_ADDR"] = MET_BASE
    return verify_desc(SPACING=spacing, NSEG=len(lengths) - 1, WINDOW=window,
                       FP_SHIFT=auto_fp_shift(sum(lengths)), PLACE_LAG=place_lag, MET_EN=1,
                       **dict(segments, **fields))


def verify_host(desc, taps):
    return host_job(desc, taps, verify_build=True)


def model_record(sc, desc, kwargs):
    """Verify model record of the frame that the next job draws, the generator left
    where it was, and the NCO fields set from the frame."""
    state = sc.rng.bit_generator.state
    frame = sc.frame_samples(desc, **kwargs)
    sc.rng.bit_generator.state = state
    inc, phase = channel.nco_fields(frame)
    desc["NCO_PHASE0"] = phase
    if kwargs.get("true_drift") is None:
        desc["NCO_INC"] = inc
    packed = fd.unpack_desc(fd.pack_desc(desc))
    key = sc.block.keys.keys[desc["SLOT"]]
    last = verify.span_end(packed)
    rec, metrics, info = verify.run_job(packed, key, sc.taps, frame.x_i[:last + 1],
                                        frame.x_q[:last + 1])
    return rec, metrics, info


def run_verify(sc, text, desc, kwargs, accept=None, seen=None, latency=False):
    """Run one job on its own capture and confirm the model record the search expected."""
    rec, metrics, _ = model_record(sc, desc, kwargs)
    if accept is not None and not accept(rec):
        raise ValueError("%s: the model gives %s" % (text, reason_text(rec)))
    sc.note("%s, candidate %d: model %s" % (text, desc["PLACE_LAG"], reason_text(rec)))
    sc.note("  " + span_beats_text(desc, metrics))
    job = sc.simple_job(desc, kwargs, latency=latency)
    if dict(job.record, SEQ=0) != dict(rec, SEQ=0):
        raise ValueError("%s: the streamed frame differs from the one checked: %s against %s"
                         % (text, job.record, rec))
    if seen is not None:
        seen[0] |= rec["REASON"]
    return job


def invalid_job(sc, desc, text):
    sc.note("INVALID: " + text)
    job = sc.push_job(desc)
    if job.armed or job.record["STATUS"] != fd.ST_INVALID:
        raise ValueError("%s: the model does not refuse the descriptor" % text)
    sc.expect_record(job)
    sc.write(fd.A_IRQ_STATUS, 0x1F)


def earliest(k):
    return 0x400000 * (k + 1)


@scenario("span_attacks")
def _span_attacks(sc):
    """Every attack kind and variant at the candidate that the attacker moved, a
    candidate on the sidelobes of delayed copies, and a candidate on noise."""
    confine_taps(sc)
    sc.setup()
    sc.set_gaps("random")
    seen = [0]
    for k, case in enumerate(vectors.ATTACK_CASES):
        desc = verify_desc(SPACING=case.spacing, WINDOW=case.window, SEG_LEN0=case.pulses,
                           MET_EN=1, MET_ADDR=MET_BASE, SEED=0x92000 * (k + 1),
                           EARLIEST=earliest(k), TAG=0x7700 + k)
        verify_host(desc, sc.taps)
        if case.pk_log2 is not None:
            desc["PK_LOG2"] = case.pk_log2

        # Take the inline model's first path of the attacked frame as the host's candidate
        kwargs, attack_seed, twin, rec, info = confined_attack(sc, case, desc, k)
        desc["PLACE_LAG"] = info["fp"]["L"]
        vectors.attack_note(sc, case, desc, kwargs, twin, rec)
        run_verify(sc, case.name(), desc, dict(kwargs, attack_seed=attack_seed), seen=seen)

    # Put the candidate on the sidelobes of late true-polarity copies
    delays = np.array([0.0, 11.0, 19.0, 27.0, 35.0, 43.0])
    base = verify_host(verify_job(0, [128], SEED=0x800000, TAG=0x770C,
                                  EARLIEST=earliest(12)), sc.taps)
    for attempt in range(200):
        base["SEED"] = 0x800000 + 0x100 * attempt
        rng = np.random.default_rng([attempt, 3])
        gains = np.concatenate([[1.0], 10 ** (rng.uniform(11, 12, 5) / 20.0)
                                * np.exp(2j * math.pi * rng.random(5))])
        kwargs = dict(snr_db=-5.0, path_lag=100.0, profile=(delays, gains))
        state = sc.rng.bit_generator.state
        frame = sc.frame_samples(base, **kwargs)
        sc.rng.bit_generator.state = state
        _, phase = channel.nco_fields(frame)
        probe = dict(base, NCO_INC=0, NCO_PHASE0=phase)
        inline = dict(probe, SPAN_EN=0, EARLY_EN=0)
        rec, _, _, info = core.run_frame(fd.unpack_desc(fd.pack_desc(inline)),
                                         sc.block.keys.keys[0], sc.taps, sc.tpl0, sc.tpl1,
                                         frame.x_i, frame.x_q)
        if rec["STATUS"] == fd.ST_OK and \
                100.0 + channel.MF_CENTRE - rec["FP_Q6"] / 64.0 >= rates.MOVE_LEAST:
            break
        sc.rng.random()
    else:
        raise ValueError("no delayed-copy frame moves the first path")
    base["PLACE_LAG"] = info["fp"]["L"]
    run_verify(sc, "delayed copies, N 128, spacing 4, candidate on the sidelobes", base, kwargs,
               seen=seen)

    # Commit-only attacker at +20 dB with a candidate 5 samples ahead of the true peak,
    # then the same frame without it and the candidate on the peak
    true_lag = int(math.floor(100.0 + channel.MF_CENTRE))
    q4 = dict(snr_db=-5.0, path_lag=100.0, profile=SINGLE)
    cases = (("commit-only attack, candidate 5 samples early", true_lag - 5,
              dict(q4, attack="edlc", edlc_variant="commit_only", attack_db=20.0,
                   attack_taps=channel.mf_taps(), attack_seed=[0x78, 0]),
              lambda rec: rec["REASON"] >> fd.RSN_WEAK & 1),
             ("legitimate frame, candidate on the true peak", true_lag, q4,
              lambda rec: rec["REASON"] == 0),
             ("legitimate frame, candidate on noise", None, q4,
              lambda rec: rec["REASON"] >> fd.RSN_WEAK & 1))
    for k, (text, lag, kwargs, accept) in enumerate(cases):
        desc = verify_host(verify_job(1, [4096], place_lag=lag or 60,
                                      SEED=0x810000 + 0x100 * k, TAG=0x770D + k,
                                      EARLIEST=earliest(13 + k), MET_ADDR=MET_BASE), sc.taps)

        # Move the candidate over noise lags until its coherent energy is below COH_MIN
        if lag is None:
            for trial in range(60, 40, -1):
                desc["PLACE_LAG"] = trial
                if accept(model_record(sc, desc, kwargs)[0]):
                    break
        run_verify(sc, text, desc, kwargs, accept, seen)

    # Move a late twin back onto the true path with a raised commit, and send the
    # generator's delayed copies; the candidate is the inline model's first path
    profile = (np.array([0.0, 6.0]), np.array([1.0, 10 ** (17 / 20.0) * 1j]))
    common = dict(snr_db=-12.0, path_lag=100.0, profile=profile)
    draws = (
        ("late twin moved back onto the true path", 1, 1024,
         lambda attempt: dict(common, attack="edlc", attack_db=10.0, attack_shift=6.0,
                              edlc_variant="raised", commit_raise=1.0, attack_taps=REACH_TAPS,
                              attack_seed=[0x7A, attempt]), common),
        ("delayed-copy attack, N 64, spacing 8", 1, 64,
         lambda attempt: delayed_draw(attempt), None),
    )
    for k, (text, spacing, count, draw, twin) in enumerate(draws):
        desc = verify_host(verify_job(spacing, [count], SEED=0x820000 + 0x10000 * k,
                                      TAG=0x7710 + k, EARLIEST=earliest(16 + k)), sc.taps)
        kwargs, first = moved_candidate(sc, desc, draw, text, twin)
        desc["PLACE_LAG"] = first
        run_verify(sc, text, desc, kwargs, seen=seen)
    require_bits(seen[0], SPAN_BITS, "verify span_attacks")


def delayed_draw(attempt):
    draw = np.random.default_rng([0x72, attempt])
    advance = float(draw.choice([4.0, 5.0, 6.0]))
    return dict(snr_db=-5.0, path_lag=100.0, profile=SINGLE, attack="delayed",
                attack_db=float(draw.uniform(10.0, 14.0)),
                delays=channel.copy_delays(16, advance, 5), attack_seed=[0x7B, attempt])


def inline_first_path(sc, desc, kwargs):
    """Inline model record and first path of the frame that the next job draws."""
    key = sc.block.keys.keys[desc["SLOT"]]
    state = sc.rng.bit_generator.state
    frame = sc.frame_samples(desc, **kwargs)
    sc.rng.bit_generator.state = state
    inc, phase = channel.nco_fields(frame)
    inline = dict(desc, NCO_INC=inc, NCO_PHASE0=phase, SPAN_EN=0, EARLY_EN=0)
    rec, _, _, info = core.run_frame(fd.unpack_desc(fd.pack_desc(inline)), key, sc.taps,
                                     sc.tpl0, sc.tpl1, frame.x_i, frame.x_q)
    return rec, info


def moved_candidate(sc, desc, draw, text, twin=None, attempts=40):
    """Frame arguments of the first draw whose inline first path lies at least 1 m ahead
    of the true one, or of its unattacked twin's when twin gives the twin's arguments,
    and that first path, which the host hands over as its candidate. SEED moves on with
    every draw, so the polarity sequence changes as well."""
    first_seed = desc["SEED"]
    for attempt in range(attempts):
        desc["SEED"] = first_seed + 0x100 * attempt
        kwargs = draw(attempt)
        rec, info = inline_first_path(sc, desc, kwargs)
        if rec["STATUS"] == fd.ST_OK:
            ahead = 100.0 + channel.MF_CENTRE - rec["FP_Q6"] / 64.0
            if twin is not None:
                other, _ = inline_first_path(sc, desc, twin)
                ahead = (other.get("FP_Q6", 0) - rec["FP_Q6"]) / 64.0
            if ahead >= rates.MOVE_LEAST:
                return kwargs, info["fp"]["L"]
        sc.rng.random()
    raise ValueError("%s: no draw in %d moves the first path" % (text, attempts))


@scenario("span_cases")
def _span_cases(sc):
    """Tested lags at the end of the checker's lags, a far path, a residual carrier
    error, a zero noise floor and 64 pulses at spacing 4."""
    confine_taps(sc)
    sc.setup()
    sc.set_gaps("random")
    seen = [0]

    # Put F + CHK_SPAN at the last checked lag, then one past it, on an attacked frame
    attack = dict(snr_db=0.0, path_lag=100.0, profile=SINGLE, attack="cicada", attack_db=10.0,
                  attack_shift=5.0, attack_seed=[0x79, 0])
    legit = dict(snr_db=5.0, path_lag=100.0, profile=SINGLE)
    edges = ((59, 4, attack, 102), (63, 0, attack, 102), (60, 4, attack, 102),
             (63, 1, attack, 102), (59, 4, legit, 107), (60, 4, legit, 107))
    for k, (pre_offset, chk_span, kwargs, candidate) in enumerate(edges):
        desc = verify_host(verify_job(1, [512], place_lag=candidate, SEED=0x78000 + 0x100 * k,
                                      TAG=0x7800 + k, EARLIEST=earliest(k),
                                      MET_ADDR=MET_BASE), sc.taps)
        desc.update({"PRE_OFFSET": pre_offset, "CHK_SPAN": chk_span})
        outside = pre_offset + chk_span > 63
        if outside:
            accept = lambda rec: rec["REASON"] == 1 << fd.RSN_OUTSIDE
        elif kwargs is legit:
            accept = lambda rec: rec["REASON"] == 0
        else:
            accept = lambda rec: not rec["REASON"] >> fd.RSN_OUTSIDE & 1
        text = "%s, F + CHK_SPAN at checked lag %d" % (
            "legitimate frame" if kwargs is legit else "Cicada at +10 dB", pre_offset + chk_span)
        run_verify(sc, text, desc, dict(kwargs), accept, seen)

    # Check a far path, a carrier 60 ppb off over 16,384 pulses and 64 pulses at spacing 4
    far = (np.array([0.0, 72.0]), np.array([1.0, 10 ** (-3 / 20.0) * 1j]))
    strong = (np.array([0.0, 2.0]), np.array([1.0, 2.0 * 1j]))
    ghost = (np.array([0.0, 3.0]), np.array([1.0, 10 ** (15 / 20.0) * 1j]))
    ppm = 12.0
    drift, inc = channel.residual_fields(ppm, 60.0)
    jobs = (
        ("-3 dB path 72 samples later, N 4096, spacing 4", verify_job(0, [4096]),
         dict(snr_db=5.0, path_lag=100.0, profile=far)),
        ("+6 dB path 2 samples later, 60 ppb residual, N 16384, spacing 8",
         verify_job(1, [4096] * 4, DRIFT=drift, NCO_INC=inc),
         dict(snr_db=5.0, ppm=ppm, path_lag=100.0, profile=strong,
              true_drift=channel.ppm_fields(ppm)[0])),
        ("N 64, spacing 4, +15 dB path 3 samples later", verify_job(0, [64], window=256),
         dict(snr_db=0.0, path_lag=100.0, profile=ghost)),
    )
    # Stream these at one beat every two cycles, so 16,384 pulses end inside the poll limit
    sc.set_gaps("full")
    for k, (text, desc, kwargs) in enumerate(jobs):
        desc.update(SEED=0x79000 + 0x1000 * k, TAG=0x7806 + k, EARLIEST=earliest(6 + k),
                    MET_ADDR=MET_BASE, PLACE_LAG=107)
        verify_host(desc, sc.taps)
        run_verify(sc, text, desc, kwargs, seen=seen)

    sc.set_gaps("random")

    # Give a noise-free frame, so the floor and E at the candidate are zero
    desc = verify_host(verify_job(2, [128], window=256, place_lag=107, SEED=0x7C000,
                                  TAG=0x780A, EARLIEST=earliest(10), MET_ADDR=MET_BASE,
                                  DC_EN=0), sc.taps)
    for k, (text, kwargs) in enumerate((
            ("noise-free path", dict(noise_sigma=0.0, dc=(0.0, 0.0), amplitude=20.0,
                                     profile=SINGLE, path_lag=100.0)),
            ("every sample zero", dict(noise_sigma=0.0, dc=(0.0, 0.0), amplitude=0.0,
                                       path_lag=100.0)))):
        run_verify(sc, text, dict(desc, TAG=0x780A + k, SEED=0x7C000 + 0x100 * k,
                                  EARLIEST=earliest(10 + k)), kwargs, seen=seen)
    require_bits(seen[0], (1 << fd.RSN_OUTSIDE) | (1 << fd.RSN_WEAK), "verify span_cases")


@scenario("span_invalid")
def _span_invalid(sc):
    """Every validation rule of the span fields once in the verify build."""
    sc.setup()
    good = verify_host(verify_job(1, [1024], PRE_OFFSET=24, EARLY_SPAN=4, SEED=0x79000,
                                  TAG=0x7900, EARLIEST=earliest(0)), REACH_TAPS)

    # Refuse a span job while taps outside 6 to 9 are active
    sc.note("the full taps become active with a job that has the span check off")
    sc.simple_job(dict(good, SPAN_EN=0, MET_EN=0, TAG=0x7901, SEED=0x79100,
                       EARLIEST=earliest(1)), {"snr_db": 5.0, "path_lag": 100.0})
    invalid_job(sc, dict(good, TAG=0x7902), "full MF taps")

    # Confine the taps and make them active with another job
    sc.note("matched filter taps confined to taps 6 to 9")
    for k, tap in enumerate(REACH_TAPS):
        sc.write(fd.A_MF_TAP0 + 4 * k, tap & 0xFF)
    sc.write(fd.A_MF_COMMIT, 1)
    sc.taps = list(REACH_TAPS)
    sc.block.taps = list(REACH_TAPS)
    sc.simple_job(dict(good, SPAN_EN=0, MET_EN=0, TAG=0x7903, SEED=0x79200,
                       EARLIEST=earliest(2)), {"snr_db": 5.0, "path_lag": 100.0})
    rules = [
        ("ALIAS_DEPTH 1", {"ALIAS_DEPTH": 1}),
        ("SLF_FRAC 12", {"SLF_FRAC": 12}),
        ("NARROW_FRAC 7", {"NARROW_FRAC": 7, "NARROW_MIN": 1}),
        ("COH_MIN 0", {"COH_MIN": 0}),
        ("CHK_SPAN 5", {"CHK_SPAN": 5}),
        ("PRE_SPAN 11", {"PRE_SPAN": 11, "PRE_OFFSET": 32}),
        ("PRE_SPAN above PRE_OFFSET", {"PRE_SPAN": 10, "PRE_OFFSET": 9, "EARLY_SPAN": 4}),
        ("UEX_THR 0", {"UEX_THR": 0}),
        ("PRE_SCALE 0 with earlier lags", {"PRE_SCALE": 0}),
        ("UEX_THR exponent 22", {"UEX_THR": 22 << 11 | 5}),
        ("COH_MIN exponent 25", {"COH_MIN": 25 << 7 | 5}),
        ("NARROW_MIN exponent 25", {"NARROW_MIN": 25 << 7 | 5}),
    ]
    rules += [("%s exponent 22" % name, {name: 22 << 11 | 5}) for name in EXPL_NAMES]
    for k, (text, change) in enumerate(rules):
        invalid_job(sc, dict(good, TAG=0x7910 + k, **change), text)

    # Run jobs at the legal limits
    limits = (
        ("PRE_SPAN at PRE_OFFSET 10, CHK_SPAN 4",
         {"PRE_SPAN": 10, "PRE_OFFSET": 10, "EARLY_SPAN": 4, "CHK_SPAN": 4}),
        ("exponents at 21 and 24", dict(
            {name: 21 << 11 | 0x7FF for name in EXPL_NAMES + ("UEX_THR",)},
            COH_MIN=24 << 7 | 0x7F, NARROW_MIN=24 << 7 | 0x7F)),
        ("COH_MIN at its least", {"COH_MIN": 1, "UEX_THR": HUGE_LIMIT}),
    )
    for k, (text, change) in enumerate(limits):
        desc = dict(good, TAG=0x7930 + k, SEED=0x79300 + 0x100 * k, EARLIEST=earliest(3 + k),
                    MET_ADDR=MET_BASE, **change)
        if not verify.validate(desc) or not fd.validate_span(desc, True, sc.taps):
            raise ValueError("%s: the descriptor is refused" % text)
        run_verify(sc, text, desc, {"snr_db": 5.0, "path_lag": 100.0})
    sc.read(fd.A_CNT_FRAMES, 2 + len(limits))


def clean_job(sc, desc, text):
    """A legitimate job after an interruption, whose model record passes every test."""
    return run_verify(sc, text, desc, {"snr_db": 5.0, "path_lag": 100.0, "profile": SINGLE},
                      lambda rec: rec["STATUS"] == fd.ST_OK and rec["REASON"] == 0)


@scenario("span_zeroize")
def _span_zeroize(sc):
    """Zeroize of another slot, then of the running span job's slot, then a clean job."""
    confine_taps(sc)
    sc.setup(key_slots=(0, 3))
    sc.set_gaps("random")
    desc = verify_host(verify_job(1, [2048], place_lag=107, TAG=0x7A00, EARLIEST=0xD0000),
                       sc.taps)
    sc.keep("sat_before", fd.A_CNT_SAT)
    job = armed_job(sc, desc)
    x_i, x_q, _ = sc.frame(job.desc, 8, 0, sat=800, snr_db=5.0)
    sc.add(verify.capture(0xD0000 - 8, x_i, x_q))
    sc.model.index = len(sc.beats)
    sc.flush()
    sc.poll(fd.A_STATUS, fd.STATUS_RUNNING, fd.STATUS_RUNNING)
    sc.idle(2000)
    sc.write(fd.A_KEY_CMD, (1 << 9) | 3)
    sc.block.keys.zeroize(3)
    sc.poll(fd.A_KEY_STATUS, 0x100FF, 0x00001)
    sc.idle(2000)
    sc.read(fd.A_STATUS, fd.STATUS_RUNNING, fd.STATUS_RUNNING)
    sc.write(fd.A_KEY_CMD, (1 << 9) | 0)
    sc.block.keys.zeroize(0)
    sc.poll(fd.A_KEY_STATUS, 0x100FF, 0)
    job.record = {"SEQ": job.seq, "STATUS": fd.ST_ZEROIZED, "TAG": job.desc["TAG"],
                  "FRAME_TS": 0xD0000}
    sc.expect_cut_record(job)
    sc.write(fd.A_IRQ_STATUS, 0x1F)
    sc.load_key(0)
    clean_job(sc, dict(desc, TAG=0x7A01, SEG_LEN0=512, FP_SHIFT=auto_fp_shift(512),
                       EARLIEST=0xF0000, MET_ADDR=MET_BASE),
              "span job after the zeroize")


def armed_job(sc, desc):
    job = sc.push_job(desc)
    if not job.armed:
        raise ValueError("tag %04x: the job does not arm, status %d" % (
            desc["TAG"], job.record["STATUS"]))
    return job


def recover(sc, tag, addr):
    """Reset, accesses in the first cycles after it, then a clean span job."""
    sc.reset(5)
    sc.untouched = []
    sc.block = Block(sc.taps, sc.tpl0, sc.tpl1)
    sc.records = 0
    sc.model.index = len(sc.beats)
    sc.flushed = len(sc.beats)
    sc.read(fd.A_ID, fd.ID_VALUE)
    sc.read(fd.A_QUEUE, 0)
    sc.read(fd.A_MF_COMMIT, 0)
    sc.memory_mode()
    sc.setup()
    desc = verify_host(verify_job(1, [512], place_lag=107, SEED=0x100 * (tag & 0xF), TAG=tag,
                                  EARLIEST=0x100000 * (tag & 0xF), MET_ADDR=addr),
                       sc.taps)
    clean_job(sc, desc, "span job after the reset")


@scenario("span_reset")
def _span_reset(sc):
    """Reset in mid-capture and while the span check runs, each followed by a clean job."""
    confine_taps(sc)
    sc.setup()
    sc.set_gaps("random")
    desc = verify_host(verify_job(1, [1024], place_lag=107, TAG=0x7B00, EARLIEST=0x30000),
                       sc.taps)
    job = armed_job(sc, desc)
    x_i, x_q, _ = sc.frame(desc, 8, 0, snr_db=5.0)
    sc.add(verify.capture(0x30000 - 8, x_i, x_q))
    sc.flush()
    sc.poll(fd.A_STATUS, fd.STATUS_RUNNING, fd.STATUS_RUNNING)
    sc.note("reset in mid-capture")
    sc.idle(2000)
    recover(sc, 0x7B01, MET_BASE)

    # Reset 20 cycles after the last beat of the span, while the checker finishes
    sc.set_gaps("full")
    desc = dict(desc, TAG=0x7B02, SEED=0x7B200, EARLIEST=0x60000)
    job = armed_job(sc, desc)
    x_i, x_q, _ = sc.frame(job.desc, 8, 0, snr_db=5.0)
    sc.add(verify.capture(0x60000 - 8, x_i, x_q))
    sc.flush()
    sc.poll(fd.A_STATUS, fd.STATUS_RUNNING, fd.STATUS_RUNNING)
    sc.note("reset 20 cycles after the last beat of the span")
    sc.idle(len(x_i) // 2 + 20)
    recover(sc, 0x7B03, MET_BASE)
