"""Inline span check scenarios"""

import copy
import math

import numpy as np

from . import channel, core, rates, vectors
from . import fields as fd
from .jobs import Block
from .vectors import MET_BASE, auto_fp_shift, default_desc, scenario

REACH_TAPS = channel.reach_taps(channel.mf_taps())
SINGLE = (np.array([0.0]), np.array([1.0 + 0j]))
MOST_NEGATIVE = 1 << 63
SPAN_BITS = (1 << fd.RSN_SPAN) | (1 << fd.RSN_PRE) | (1 << fd.RSN_WEAK)
EXPL_NAMES = ("EXPL_0", "EXPL_1", "EXPL_2", "EXPL_3", "EXPL_4", "EXPL_PRE")
SPAN_FIELDS = ("SPAN_EN", "CHK_SPAN", "ALIAS_DEPTH", "PRE_SPAN", "PRE_SCALE", "UEX_REL",
               "UEX_GAIN", "UEX_THR", "COH_MIN", "SLF_FRAC", "NARROW_MIN",
               "NARROW_FRAC") + EXPL_NAMES
BIT_NAMES = ((fd.RSN_COHERENCE, "COHERENCE"), (fd.RSN_PHASE, "PHASE"),
             (fd.RSN_DISPERSION, "DISPERSION"), (fd.RSN_EARLY, "EARLY"),
             (fd.RSN_OVER_ENERGY, "OVER_ENERGY"), (fd.RSN_OUTSIDE, "OUTSIDE"),
             (fd.RSN_NO_PATH, "NO_PATH"), (fd.RSN_SPAN, "SPAN"), (fd.RSN_PRE, "PRE"),
             (fd.RSN_WEAK, "WEAK"))

# Largest UEX_THR and EXPL fields that validation takes, which turn the
# unexplained-energy tests off in practice
HUGE_LIMIT = fd.EXPL_SHIFT_MAX << 11 | 0x7FF


def confine_taps(sc):
    """Commit MF taps 6 to 9 only, as the span check requires."""
    sc.taps = list(REACH_TAPS)
    sc.block = Block(sc.taps, sc.tpl0, sc.tpl1)


def use_taps(sc, taps):
    """Write and commit a tap set; the model takes it from the next job on."""
    sc.note("matched filter taps %s" % " ".join(str(t) for t in taps))
    for k, tap in enumerate(taps):
        sc.write(fd.A_MF_TAP0 + 4 * k, tap & 0xFF)
    sc.write(fd.A_MF_COMMIT, 1)
    sc.taps = list(taps)
    sc.block.taps = list(taps)


def reload_key(sc, slot=0):
    """Commit the slot's own key again, which clears its high-water mark, so a job can
    reuse SEED and replay a frame with the same polarities."""
    sc.load_key(slot, sc.block.keys.keys[slot])


def reason_text(record):
    if record.get("STATUS") != fd.ST_OK:
        return "status %d" % record.get("STATUS", -1)
    reason = record["REASON"]
    names = [name for bit, name in BIT_NAMES if reason >> bit & 1]
    return "reason %03x %s" % (reason, " ".join(names) or "clear")


def checked_duration(desc):
    """Run of the checked pulses in samples, which sets UEX_REL."""
    pos, _, segment = core.pulse_positions(desc)
    if desc["PLACE"]:
        pos = pos[segment > 0]
    return int(pos[-1] - pos[0])


def noise_estimate(desc, taps, sigma=rates.NOISE_SIGMA):
    dc_log2 = desc["DC_LOG2"] if desc["DC_EN"] else None
    return rates.noise_pe(sigma, taps, desc["MF_SHIFT"], dc_log2)


def policy_span(desc, taps, verify_build=False, sigma=rates.NOISE_SIGMA):
    """Span fields of the user guide's host policy alone, from the modem's noise estimate."""
    fields = rates.span_fields(desc, fd.span_checked(desc), noise_estimate(desc, taps, sigma),
                               rates.SPAN_POLICY, checked_duration(desc), verify_build)

    # Test no earlier lag than the job's PRE_OFFSET allows
    fields["PRE_SPAN"] = min(fields["PRE_SPAN"], desc["PRE_OFFSET"])
    return {name: fields[name] for name in SPAN_FIELDS}


def host_job(desc, taps, verify_build=False):
    """First-path, checker and span fields of the host policy, with the span check on."""
    rates.frame_fields(desc, taps)
    count = fd.span_checked(desc)
    dc_log2 = desc["DC_LOG2"] if desc["DC_EN"] else None
    desc.update(rates.host_policy(rates.NOISE_SIGMA, taps, desc["MF_SHIFT"], count, dc_log2,
                                  dict(rates.POLICY, **rates.SPAN_POLICY["F_CHANGE"])))
    fields = rates.span_fields(desc, count, noise_estimate(desc, taps), rates.SPAN_POLICY,
                               checked_duration(desc), verify_build)
    fields.pop("SIDELOBE")
    fields.pop("OVC_REL")
    desc.update(fields)
    return desc


def random_span(rng, desc, verify_build=False):
    """Legal span fields drawn across their ranges."""
    def energy(width, shift_max):
        return int(rng.integers(1, 1 << width)) | int(rng.integers(0, shift_max + 1)) << width

    pre_span = int(rng.integers(0, min(fd.PRE_SPAN_MAX, desc["PRE_OFFSET"]) + 1))
    fields = {
        "SPAN_EN": 1,
        "CHK_SPAN": int(rng.integers(0, fd.CHK_SPAN_MAX + 1)),
        "PRE_SPAN": pre_span,
        "PRE_SCALE": int(rng.integers(1 if pre_span else 0, 16)),
        "UEX_REL": int(rng.integers(0, 256)),
        "UEX_GAIN": int(rng.integers(0, 256)),
        "UEX_THR": energy(11, fd.EXPL_SHIFT_MAX),
        "ALIAS_DEPTH": 0,
        "SLF_FRAC": 0,
        "NARROW_MIN": 0,
        "NARROW_FRAC": 0,
        "COH_MIN": energy(7, fd.COH_SHIFT_MAX) if verify_build or rng.random() < 0.3 else 0,
    }

    # Keep most expected energies near the noise of N pulses, and some anywhere
    count = fd.span_checked(desc)
    for name in EXPL_NAMES:
        if rng.random() < 0.8:
            fields[name] = core.expl_encode(count * rng.uniform(0.0, 40.0))
        else:
            fields[name] = int(rng.integers(0, 1 << 11)) | int(
                rng.integers(0, fd.EXPL_SHIFT_MAX + 1)) << 11
    if not verify_build:
        fields["ALIAS_DEPTH"] = int(rng.integers(0, fd.depth_limit(desc) + 1))
        fields["SLF_FRAC"] = int(rng.integers(0, 16))
        if rng.random() < 0.5:
            fields["NARROW_MIN"] = energy(7, fd.COH_SHIFT_MAX // 2)
            fields["NARROW_FRAC"] = int(rng.integers(0, 16))
    return fields


def worst_span(desc, taps, verify_build=False):
    """Host policy fields with the most tested lags and, inline, the largest depth N allows."""
    desc.update(policy_span(desc, taps, verify_build))
    if desc["PRE_OFFSET"] < fd.PRE_SPAN_MAX:
        raise ValueError("tag %04x: PRE_OFFSET %d leaves no room for %d earlier lags" % (
            desc["TAG"], desc["PRE_OFFSET"], fd.PRE_SPAN_MAX))
    desc.update({"CHK_SPAN": fd.CHK_SPAN_MAX, "PRE_SPAN": fd.PRE_SPAN_MAX,
                 "ALIAS_DEPTH": 0 if verify_build else fd.depth_limit(desc)})
    return desc


def draw_span(rng, desc, taps, verify_build=False):
    """Span fields of a random job: off, the host policy or random legal values."""
    draw = rng.random()
    if draw < 0.25:
        desc["SPAN_EN"] = 0
        return "off"
    if draw < 0.65:
        desc.update(policy_span(desc, taps, verify_build))
        mode = "on, host policy"
    else:
        desc.update(random_span(rng, desc, verify_build))
        mode = "on, random fields"
    return "%s, CHK_SPAN %d, PRE_SPAN %d, ALIAS_DEPTH %d" % (
        mode, desc["CHK_SPAN"], desc["PRE_SPAN"], desc["ALIAS_DEPTH"])


def model_record(sc, desc, kwargs):
    """Model record of the frame that the next run_job draws, with the NCO fields a
    modem would hand over; the generator is left where it was."""
    state = sc.rng.bit_generator.state
    frame = sc.frame_samples(desc, **kwargs)
    sc.rng.bit_generator.state = state
    inc, phase = channel.nco_fields(frame)
    residual = kwargs.get("true_drift") is not None
    desc["NCO_PHASE0"] = phase
    if not residual:
        desc["NCO_INC"] = inc
    packed = fd.unpack_desc(fd.pack_desc(desc))
    key = sc.block.keys.keys[desc["SLOT"]]
    rec, _, metrics, info = core.run_frame(packed, key, sc.taps, sc.tpl0, sc.tpl1, frame.x_i,
                                           frame.x_q)
    return rec, metrics, info


def pinned(sc, desc, draw, accept=None, attempts=1, text="frame", reseed=False):
    """Frame arguments of the first draw whose model record accept takes, with the
    generator left at that draw. reseed moves SEED on with every draw, because some
    frames depend on the polarity sequence more than on the noise."""
    first_seed = desc["SEED"]
    for attempt in range(attempts):
        if reseed:
            desc["SEED"] = first_seed + 0x100 * attempt
        kwargs = draw(attempt)
        rec, metrics, info = model_record(sc, desc, kwargs)
        if accept is None or accept(rec, info, kwargs):
            return kwargs, rec, metrics, info
        sc.rng.random()
    raise ValueError("%s: no draw in %d gives the wanted record, the last gives %s" % (
        text, attempts, reason_text(rec)))


def first_path_ahead(rec, path_lag):
    """Samples by which the first path lies ahead of the true one."""
    return path_lag + channel.MF_CENTRE - rec["FP_Q6"] / 64.0


def span_beats_text(desc, metrics):
    beats = metrics[128:]
    if not beats:
        return "no span beats"
    shown = ["-" if b == MOST_NEGATIVE else "%+d" % (b - (1 << 64) if b >> 63 else b)
             for b in beats[:-1]]
    return "%d span beats, U less limit %s, energy %d" % (len(beats), " ".join(shown), beats[-1])


def run_span(sc, text, desc, draw, accept=None, attempts=1, seen=None, reseed=False):
    """Find the frame, run its job and confirm that the replay is the frame found."""
    kwargs, rec, metrics, _ = pinned(sc, desc, draw, accept, attempts, text, reseed)
    sc.note("%s: model %s" % (text, reason_text(rec)))
    if desc.get("MET_EN"):
        sc.note("  " + span_beats_text(desc, metrics))
    job, _ = sc.run_job(desc, kwargs)
    if dict(job.record, SEQ=0) != rec:
        raise ValueError("%s: the replayed frame differs from the one found" % text)
    if seen is not None and rec.get("STATUS") == fd.ST_OK:
        seen[0] |= rec["REASON"]
    return job, rec


def require_bits(seen, bits, text):
    missing = [name for bit, name in BIT_NAMES if bits >> bit & 1 and not seen >> bit & 1]
    if missing:
        raise ValueError("%s: no frame sets %s" % (text, " ".join(missing)))


def span_job(spacing, lengths, window=512, place_lag=108, **fields):
    """Register-placed job with its metrics block on."""
    segments = {"SEG_LEN%d" % k: v for k, v in enumerate(lengths)}
    return default_desc(SPACING=spacing, NSEG=len(lengths) - 1, WINDOW=window,
                        FP_SHIFT=auto_fp_shift(sum(lengths)), PLACE_LAG=place_lag,
                        MET_EN=1, **dict(segments, **fields))


def replay(sc, state):
    """Draw the same frame again, under the same key and SEED."""
    sc.rng.bit_generator.state = state
    reload_key(sc)


def fixed(**kwargs):
    return lambda attempt: dict(kwargs)


def confined_attack(sc, case, desc, index):
    """Attacked frame of a case; with the taps confined, a commit-only attacker may not
    move the first path a whole metre, so the case then takes a move of one sample."""
    try:
        return vectors.attack_frame(sc, case, desc, index)
    except ValueError as error:
        if case.move <= 1.0:
            raise
        sc.note("%s, so the case takes a first path one sample ahead" % error)
        shorter = copy.copy(case)
        shorter.move = 1.0
        return vectors.attack_frame(sc, shorter, desc, index)


@scenario("span_attacks")
def _span_attacks(sc):
    """Cicada and every early-detect/late-commit variant with the span check on."""
    confine_taps(sc)
    sc.setup()
    seen = 0
    for k, case in enumerate(vectors.ATTACK_CASES):
        desc = default_desc(SPACING=case.spacing, WINDOW=case.window, SEG_LEN0=case.pulses,
                            MET_EN=1, MET_ADDR=MET_BASE + 0x1000 * k, SEED=0x91000 * (k + 1),
                            TAG=0x7000 + k)
        host_job(desc, sc.taps)
        if case.pk_log2 is not None:
            desc["PK_LOG2"] = case.pk_log2
        kwargs, attack_seed, twin, rec, _ = confined_attack(sc, case, desc, k)
        vectors.attack_note(sc, case, desc, kwargs, twin, rec)
        sc.note("model span verdict %s" % reason_text(rec))
        job, _ = sc.run_job(desc, dict(kwargs, attack_seed=attack_seed))
        if dict(job.record, SEQ=0) != rec:
            raise ValueError("%s: the replayed frame differs from the one found" % case.name())
        seen |= rec["REASON"]
    require_bits(seen, (1 << fd.RSN_SPAN) | (1 << fd.RSN_PRE), "span_attacks")


@scenario("span_review")
def _span_review(sc):
    """Review frames: a late twin moved back onto the true path, delayed copies of true
    polarity, heavy aliasing at spacing 4 and 64 pulses with a strong ghost."""
    confine_taps(sc)
    sc.setup()
    seen = [0]

    # Move a late twin back onto the true path with a raised commit
    desc = host_job(span_job(1, [1024], MET_ADDR=MET_BASE, SEED=0x710000, TAG=0x7100),
                    sc.taps)
    profile = (np.array([0.0, 6.0]), np.array([1.0, 10 ** (17 / 20.0) * 1j]))
    common = dict(snr_db=-12.0, path_lag=100.0, profile=profile)

    def q1_draw(attempt):
        return dict(common, attack="edlc", attack_db=10.0, attack_shift=6.0,
                    edlc_variant="raised", commit_raise=1.0, attack_taps=REACH_TAPS,
                    attack_seed=[0x71, attempt])

    def q1_accept(rec, info, kwargs):
        if rec.get("STATUS") != fd.ST_OK or not rec["REASON"] >> fd.RSN_PRE & 1:
            return False
        twin, _, _ = model_record(sc, desc, common)
        return twin.get("STATUS") == fd.ST_OK and twin["FP_Q6"] - rec["FP_Q6"] >= 64 * 3.3

    run_span(sc, "late twin moved back onto the true path", desc, q1_draw, q1_accept, 20, seen,
             reseed=True)

    # Put sidelobes of late true-polarity copies ahead of a -5 dB path
    delays = np.array([0.0, 11.0, 19.0, 27.0, 35.0, 43.0])
    desc = host_job(span_job(0, [128], MET_ADDR=MET_BASE + 0x1000, SEED=0x720000, TAG=0x7101),
                    sc.taps)

    def copies_draw(attempt):
        rng = np.random.default_rng([attempt, 3])
        gains = np.concatenate([[1.0], 10 ** (rng.uniform(11, 12, 5) / 20.0)
                                * np.exp(2j * math.pi * rng.random(5))])
        return dict(snr_db=-5.0, path_lag=100.0, profile=(delays, gains))

    def copies_accept(rec, info, kwargs):
        return rec.get("STATUS") == fd.ST_OK and first_path_ahead(rec, 100.0) >= 3.3 and \
            rec["REASON"] >> fd.RSN_WEAK & 1

    run_span(sc, "delayed copies, N 128, spacing 4", desc, copies_draw, copies_accept, 200, seen,
             reseed=True)

    # Send the generator's delayed-copy attack, with copies past the alias depth
    desc = host_job(span_job(1, [64], MET_ADDR=MET_BASE + 0x2000, SEED=0x730000, TAG=0x7102),
                    sc.taps)

    def attack_draw(attempt):
        draw = np.random.default_rng([0x72, attempt])
        advance = float(draw.choice([4.0, 5.0, 6.0]))
        return dict(snr_db=-5.0, path_lag=100.0, profile=SINGLE, attack="delayed",
                    attack_db=float(draw.uniform(10.0, 14.0)),
                    delays=channel.copy_delays(16, advance, 5), attack_seed=[0x73, attempt])

    run_span(sc, "delayed-copy attack, N 64, spacing 8", desc, attack_draw,
             lambda rec, info, kwargs: rec.get("STATUS") == fd.ST_OK and
             first_path_ahead(rec, 100.0) >= 3.3, 40, seen, reseed=True)

    # Pass a first path whose stronger class path is 16 samples later
    desc = host_job(span_job(0, [128], MET_ADDR=MET_BASE + 0x3000, SEED=0x740000, TAG=0x7103),
                    sc.taps)
    strong = (np.array([0.0, 16.0]), np.array([1.0, 10 ** (6 / 20.0) * 1j]))
    run_span(sc, "legitimate path with a stronger class path", desc,
             fixed(snr_db=5.0, path_lag=100.0, profile=strong),
             lambda rec, info, kwargs: rec.get("STATUS") == fd.ST_OK and rec["REASON"] == 0,
             10, seen)

    # Alias a +11 dB path onto a +5 dB first path at spacing 4, depth 8
    alias = (np.array([0.0, 8.0]), np.array([1.0, 10 ** (6 / 20.0) * 1j]))
    for k, (text, attack) in enumerate((("heavy alias at depth 8", None),
                                        ("heavy alias at depth 8 with a guessed head",
                                         dict(attack="cicada", attack_db=-5.0,
                                              attack_shift=1.0)))):
        desc = host_job(span_job(0, [1024], SB_SPAN=7, MET_ADDR=MET_BASE + 0x4000 + 0x1000 * k,
                                 SEED=0x750000 + 0x100 * k, TAG=0x7104 + k), sc.taps)
        if desc["ALIAS_DEPTH"] != 8:
            raise ValueError("%s: host depth %d" % (text, desc["ALIAS_DEPTH"]))
        kwargs = dict(snr_db=5.0, path_lag=100.0, profile=alias)
        if attack:
            kwargs.update(attack, attack_seed=[0x73, k])
            accept = lambda rec, info, kwargs: rec.get("STATUS") == fd.ST_OK and \
                rec["REASON"] >> fd.RSN_SPAN & 1
        else:
            accept = lambda rec, info, kwargs: rec.get("STATUS") == fd.ST_OK and \
                rec["REASON"] == 0
        run_span(sc, text, desc, fixed(**kwargs), accept, 10, seen)

    # Run 64 pulses at spacing 4, where N bounds the depth at 4, with a strong ghost
    ghost = (np.array([0.0, 3.0]), np.array([1.0, 10 ** (15 / 20.0) * 1j]))
    for k, (text, attack) in enumerate((
            ("N 64, spacing 4, +15 dB path 3 samples later", dict(profile=ghost)),
            ("N 64, spacing 4, +15 dB Cicada ghost", dict(profile=SINGLE, attack="cicada",
                                                          attack_db=15.0, attack_shift=5.0)))):
        desc = host_job(span_job(0, [64], window=256, MET_ADDR=MET_BASE + 0x6000 + 0x1000 * k,
                                 SEED=0x760000 + 0x100 * k, TAG=0x7106 + k), sc.taps)
        if desc["ALIAS_DEPTH"] != 4:
            raise ValueError("%s: host depth %d" % (text, desc["ALIAS_DEPTH"]))

        def ghost_draw(attempt, attack=attack):
            kwargs = dict(snr_db=0.0, path_lag=100.0, **attack)
            if "attack" in attack:
                kwargs["attack_seed"] = [0x74, attempt]
            return kwargs

        run_span(sc, text, desc, ghost_draw,
                 lambda rec, info, kwargs: rec.get("STATUS") == fd.ST_OK and
                 not rec["REASON"] >> fd.RSN_OUTSIDE & 1, 20, seen)
    require_bits(seen[0], SPAN_BITS, "span_review")


@scenario("span_channels")
def _span_channels(sc):
    """A far path at N = 4,096, a 60 ppb residual carrier at N = 16,384 and a zero floor."""
    confine_taps(sc)
    sc.setup()
    sc.memory_mode(aw_ready=60, w_ready=60, b_delay=8)

    # Explain a -3 dB path 72 samples later through the class tail
    desc = host_job(span_job(0, [4096], MET_ADDR=MET_BASE, SEED=0x72000, TAG=0x7200), sc.taps)
    far = (np.array([0.0, 72.0]), np.array([1.0, 10 ** (-3 / 20.0) * 1j]))
    run_span(sc, "-3 dB path 72 samples later, N 4096, spacing 4", desc,
             fixed(snr_db=5.0, path_lag=100.0, profile=far),
             lambda rec, info, kwargs: rec.get("STATUS") == fd.ST_OK, 1)

    # Hand over the offset 60 ppb off, with a +6 dB path 2 samples after the first
    ppm = 12.0
    desc = span_job(1, [4096] * 4, MET_ADDR=MET_BASE + 0x1000, SEED=0x72100, TAG=0x7201)
    drift, inc = channel.residual_fields(ppm, -60.0)
    desc.update({"DRIFT": drift, "NCO_INC": inc})
    host_job(desc, sc.taps)
    strong = (np.array([0.0, 2.0]), np.array([1.0, 2.0 * 1j]))
    run_span(sc, "+6 dB path 2 samples later, 60 ppb residual, N 16384, UEX_REL %d" %
             desc["UEX_REL"], desc,
             fixed(snr_db=5.0, ppm=ppm, path_lag=100.0, profile=strong,
                   true_drift=channel.ppm_fields(ppm)[0]),
             lambda rec, info, kwargs: rec.get("STATUS") == fd.ST_OK, 1)

    # Repeat it at spacing 4, where the model has given PRE on this frame
    desc = span_job(0, [4096] * 4, MET_ADDR=MET_BASE + 0x1800, SEED=0x72180, TAG=0x7210)
    desc.update({"DRIFT": drift, "NCO_INC": inc})
    host_job(desc, sc.taps)
    run_span(sc, "+6 dB path 2 samples later, 60 ppb residual, N 16384, spacing 4, UEX_REL %d" %
             desc["UEX_REL"], desc,
             fixed(snr_db=5.0, ppm=ppm, path_lag=100.0, profile=strong,
                   true_drift=channel.ppm_fields(ppm)[0]),
             lambda rec, info, kwargs: rec.get("STATUS") == fd.ST_OK, 1)

    # Leave the floor lags exactly zero, with the noise estimate of a working modem
    # and with an estimate of zero
    base = default_desc(SPACING=2, WINDOW=256, SEG_LEN0=128, FP_SHIFT=2, DC_EN=0, NF_LOG2=3,
                        MF_SHIFT=2, STS_OFFSET=64, THR_MIN=1000, PLACE_LAG=120, MET_EN=1,
                        TAG=0x7202)
    quiet = dict(noise_sigma=0.0, dc=(0.0, 0.0), amplitude=20.0, profile=SINGLE)
    for k, sigma in enumerate((rates.NOISE_SIGMA, 0.0)):
        desc = dict(base, MET_ADDR=MET_BASE + 0x2000 + 0x1000 * k, SEED=0x72200 + 0x100 * k,
                    TAG=0x7202 + k)
        desc.update(policy_span(desc, sc.taps, sigma=sigma))
        text = "all-zero floor, span fields from a noise of %.0f LSB" % sigma
        if not fd.validate(desc, taps=sc.taps):
            sc.note("%s: the descriptor is INVALID, UEX_THR %04x" % (text, desc["UEX_THR"]))
            invalid_record(sc, desc)
            continue

        # Find a path lag whose floor lags hold exactly zero under this job's sequence
        run_span(sc, text, desc, lambda attempt: dict(quiet, path_lag=100.0 + attempt),
                 lambda rec, info, kwargs: rec.get("STATUS") == fd.ST_OK and
                 info["fp"]["FLOOR_FULL"] == 0, 32)


def invalid_record(sc, desc):
    """Push a descriptor that validation refuses and check its INVALID record."""
    job = sc.push(desc)
    if sc.start(job) or job.record["STATUS"] != fd.ST_INVALID:
        raise ValueError("tag %04x: the model does not refuse the descriptor" % desc["TAG"])
    slot = sc.next_slot()
    sc.poll(fd.A_CNT_RECORDS, 0xFFFFFFFF, sc.records)
    sc.expect(sc.record_words(job, slot, frame_bound=False))
    sc.write(fd.A_IRQ_STATUS, 0x1F)
    sc.irq_pending = False
    return job


@scenario("span_lags")
def _span_lags(sc):
    """Tested lags at both ends of the checker's 64 lags, and the width test."""
    confine_taps(sc)
    sc.setup()
    path = 100.0
    seen = [0]

    # Find the first path of an attacked frame once; the checker base does not move it
    probe = host_job(span_job(1, [512], MET_ADDR=MET_BASE, SEED=0x73000, TAG=0x7300), sc.taps)
    attack = dict(snr_db=0.0, path_lag=path, profile=SINGLE, attack="cicada", attack_db=10.0,
                  attack_shift=5.0)
    kwargs, rec, _, info = pinned(
        sc, probe, lambda attempt: dict(attack, attack_seed=[0x75, attempt]),
        lambda rec, info, kwargs: rec.get("STATUS") == fd.ST_OK and
        rec["REASON"] & SPAN_BITS, 20, "attacked frame")
    first = info["fp"]["L"]
    state = sc.rng.bit_generator.state
    sc.note("attacked frame: first path %d" % first)

    # Put F + CHK_SPAN at the last checked lag, then one lag past it
    for k, reach in enumerate((63, 64)):
        desc = dict(probe, PLACE_LAG=first + probe["CHK_SPAN"] - reach + probe["PRE_OFFSET"],
                    MET_ADDR=MET_BASE + 0x1000 * (k + 1), TAG=0x7301 + k)
        if reach == 63:
            accept = lambda rec, info, kwargs: rec.get("STATUS") == fd.ST_OK and \
                not rec["REASON"] >> fd.RSN_OUTSIDE & 1 and rec["REASON"] & SPAN_BITS
        else:
            accept = lambda rec, info, kwargs: rec.get("STATUS") == fd.ST_OK and \
                rec["REASON"] == 1 << fd.RSN_OUTSIDE
        replay(sc, state)
        run_span(sc, "F + CHK_SPAN at checked lag %d" % reach, desc, fixed(**kwargs), accept,
                 1, seen)

    # Repeat both ends on a legitimate frame, which passes at the last checked lag
    clean = host_job(span_job(1, [512], MET_ADDR=MET_BASE + 0xB000, SEED=0x73B00,
                              TAG=0x730B), sc.taps)
    clean_kwargs, _, _, clean_info = pinned(
        sc, clean, fixed(snr_db=5.0, path_lag=path, profile=SINGLE),
        lambda rec, info, kwargs: rec.get("STATUS") == fd.ST_OK and rec["REASON"] == 0, 10,
        "legitimate frame")
    clean_first = clean_info["fp"]["L"]
    clean_state = sc.rng.bit_generator.state
    for k, reach in enumerate((63, 64)):
        desc = dict(clean, PLACE_LAG=clean_first + clean["CHK_SPAN"] - reach +
                    clean["PRE_OFFSET"], MET_ADDR=MET_BASE + 0xC000 + 0x1000 * k,
                    TAG=0x730C + k)
        want = 1 << fd.RSN_OUTSIDE if reach == 64 else 0
        replay(sc, clean_state)
        run_span(sc, "legitimate frame, F + CHK_SPAN at checked lag %d" % reach, desc,
                 fixed(**clean_kwargs),
                 lambda rec, info, kwargs, want=want: rec.get("STATUS") == fd.ST_OK and
                 rec["REASON"] == want, 1, seen)

    # Leave the earlier lags before the base untested, with F 5 lags after it
    desc = dict(probe, PLACE_LAG=first + 5, PRE_OFFSET=10, EARLY_SPAN=4, TAG=0x7303,
                MET_ADDR=MET_BASE + 0x3000)
    replay(sc, state)
    run_span(sc, "F at the base plus 5, PRE_SPAN 10", desc, fixed(**kwargs),
             lambda rec, info, kwargs: rec.get("STATUS") == fd.ST_OK, 1, seen)

    # Test the width of a legitimate single path, with each neighbour left out in turn.
    # PK_LOG2 1 puts F on the peak, where both neighbours keep about 0.63 of it.
    legit = host_job(span_job(1, [512], MET_ADDR=MET_BASE + 0x4000, SEED=0x73400,
                              TAG=0x7304), sc.taps)
    legit.update({"UEX_THR": HUGE_LIMIT, "SLF_FRAC": 0, "PK_LOG2": 1})
    kwargs, rec, _, info = pinned(sc, legit, fixed(snr_db=5.0, path_lag=path - 0.5,
                                                   profile=SINGLE),
                                  lambda rec, info, kwargs: rec.get("STATUS") == fd.ST_OK, 1,
                                  "single path")
    first = info["fp"]["L"]
    state = sc.rng.bit_generator.state
    count = rec["N"]
    t_i, t_q = rec["T_I"], rec["T_Q"]
    if t_i >> 31:
        t_i -= 1 << 32
    if t_q >> 31:
        t_q -= 1 << 32
    coherent = (t_i * t_i + t_q * t_q) // (256 * count)
    cases = (
        ("policy width limit", {}, False),
        ("width limit 15/16", {"NARROW_FRAC": 15}, True),
        ("width limit 15/16, gate above the path", {
            "NARROW_FRAC": 15, "NARROW_MIN": core.coh_encode(4 * coherent)}, False),
        ("width limit 15/16, F at the base", {
            "NARROW_FRAC": 15, "PLACE_LAG": first + legit["PRE_OFFSET"], "PRE_SPAN": 0,
            "EARLY_SPAN": 0, "CHK_SPAN": 4}, True),
        ("width limit 15/16, F at the last checked lag", {
            "NARROW_FRAC": 15, "PLACE_LAG": first - 63 + legit["PRE_OFFSET"], "CHK_SPAN": 0},
         True),
    )
    for k, (text, change, narrow) in enumerate(cases):
        desc = dict(legit, MET_ADDR=MET_BASE + 0x5000 + 0x1000 * k, TAG=0x7305 + k, **change)
        want = (1 << fd.RSN_SPAN) if narrow else 0
        replay(sc, state)
        run_span(sc, text, desc, fixed(**kwargs),
                 lambda rec, info, kwargs, want=want: rec.get("STATUS") == fd.ST_OK and
                 rec["REASON"] & SPAN_BITS == want, 1, seen)

    # Raise the commit of an attacker towards the ADC range, so its tail is narrow at F
    raised = host_job(span_job(1, [512], MET_ADDR=MET_BASE + 0xA000, SEED=0x73A00,
                               TAG=0x730A), sc.taps)
    raised.update({"UEX_THR": HUGE_LIMIT, "PRE_SCALE": 1, "SLF_FRAC": 0})

    def narrow_draw(attempt):
        draw = np.random.default_rng([0x76, attempt])
        return dict(snr_db=float(draw.uniform(-5.0, 5.0)), path_lag=path, profile=SINGLE,
                    attack="edlc", edlc_variant="raised", commit_raise=1.0,
                    attack_db=float(draw.uniform(0.0, 20.0)),
                    attack_shift=float(draw.uniform(1.0, 4.0)),
                    commit_latency=float(draw.uniform(0.5, 2.0)), attack_seed=[0x77, attempt])

    run_span(sc, "raised commit, narrow first path", raised, narrow_draw,
             lambda rec, info, kwargs: rec.get("STATUS") == fd.ST_OK and
             rec["REASON"] & SPAN_BITS == 1 << fd.RSN_SPAN, 200, seen)
    require_bits(seen[0], (1 << fd.RSN_SPAN) | (1 << fd.RSN_OUTSIDE), "span_lags")


@scenario("span_invalid")
def _span_invalid(sc):
    """Every validation rule of the span fields once, then jobs at the legal limits."""
    sc.setup()
    good = host_job(span_job(1, [1024], PRE_OFFSET=24, EARLY_SPAN=4, MET_ADDR=MET_BASE,
                             SEED=0x74000, TAG=0x7400), REACH_TAPS)

    # Refuse a span job while taps outside 6 to 9 are active
    sc.note("the full taps become active with a job that has the span check off")
    sc.run_job(dict(good, SPAN_EN=0, MET_EN=0, TAG=0x7401, SEED=0x74100),
               {"snr_db": 5.0, "path_lag": 100.0})
    sc.note("INVALID: full MF taps")
    invalid_record(sc, dict(good, TAG=0x7402))

    # Confine the taps and make them active with another job
    use_taps(sc, REACH_TAPS)
    sc.run_job(dict(good, SPAN_EN=0, MET_EN=0, TAG=0x7403, SEED=0x74200),
               {"snr_db": 5.0, "path_lag": 100.0})
    rules = [
        ("CHK_SPAN 5", {"CHK_SPAN": 5}),
        ("CHK_SPAN 7", {"CHK_SPAN": 7}),
        ("PRE_SPAN 11", {"PRE_SPAN": 11, "PRE_OFFSET": 32}),
        ("PRE_SPAN above PRE_OFFSET", {"PRE_SPAN": 10, "PRE_OFFSET": 9, "EARLY_SPAN": 4}),
        ("UEX_THR 0", {"UEX_THR": 0}),
        ("PRE_SCALE 0 with earlier lags", {"PRE_SCALE": 0}),
        ("UEX_THR exponent 22", {"UEX_THR": 22 << 11 | 5}),
        ("COH_MIN exponent 25", {"COH_MIN": 25 << 7 | 5}),
        ("NARROW_MIN exponent 25", {"NARROW_MIN": 25 << 7 | 5}),
        ("NARROW_FRAC with NARROW_MIN 0", {"NARROW_FRAC": 7, "NARROW_MIN": 0}),
        ("ALIAS_DEPTH 9", {"ALIAS_DEPTH": 9}),
        ("ALIAS_DEPTH 5 at N = 64", {"ALIAS_DEPTH": 5, "SEG_LEN0": 64}),
    ]
    rules += [("%s exponent 22" % name, {name: 22 << 11 | 5}) for name in EXPL_NAMES]
    for k, (text, change) in enumerate(rules):
        sc.note("INVALID: " + text)
        invalid_record(sc, dict(good, TAG=0x7410 + k, **change))

    # Run jobs at the legal limit of each bounded field
    limits = (
        ("ALIAS_DEPTH 4 at N = 64", {"ALIAS_DEPTH": 4, "SEG_LEN0": 64, "FP_SHIFT": 0}),
        ("PRE_SPAN at PRE_OFFSET 10, CHK_SPAN 4",
         {"PRE_SPAN": 10, "PRE_OFFSET": 10, "EARLY_SPAN": 4, "CHK_SPAN": 4}),
        ("exponents at 21 and 24", dict(
            {name: 21 << 11 | 0x7FF for name in EXPL_NAMES + ("UEX_THR",)},
            COH_MIN=24 << 7 | 0x7F, NARROW_MIN=24 << 7 | 0x7F, NARROW_FRAC=15)),
        ("PRE_SCALE 0 with PRE_SPAN 0", {"PRE_SCALE": 0, "PRE_SPAN": 0}),
    )
    for k, (text, change) in enumerate(limits):
        desc = dict(good, MET_ADDR=MET_BASE + 0x1000 * (k + 1), TAG=0x7430 + k,
                    SEED=0x74300 + 0x100 * k, **change)
        if not fd.validate(desc, taps=sc.taps):
            raise ValueError("%s: the descriptor is refused" % text)
        run_span(sc, text, desc, fixed(snr_db=5.0, path_lag=100.0),
                 lambda rec, info, kwargs: rec.get("STATUS") == fd.ST_OK, 1)
    sc.read(fd.A_CNT_FRAMES, 2 + len(limits))


def clean_job(sc, desc, text):
    """A legitimate job after an interruption, whose model record passes every test."""
    return run_span(sc, text, desc, fixed(snr_db=5.0, path_lag=100.0, profile=SINGLE),
                    lambda rec, info, kwargs: rec.get("STATUS") == fd.ST_OK and
                    rec["REASON"] == 0, 10)


@scenario("span_zeroize")
def _span_zeroize(sc):
    """Zeroize of another slot, then of the running span job's slot, then a clean job."""
    confine_taps(sc)
    sc.setup(key_slots=(0, 3))
    desc = host_job(span_job(1, [2048], MET_ADDR=MET_BASE, TAG=0x7500), sc.taps)
    job = armed_job(sc, desc)
    frame = vectors.quiet_frame(sc, job.desc, snr_db=5.0)
    sc.poll(fd.A_STATUS, fd.STATUS_ARMED, fd.STATUS_ARMED)
    index = sc.start_frame(frame.x_i, frame.x_q, "R", 16)
    sc.idle(3000)
    sc.write(fd.A_KEY_CMD, (1 << 9) | 3)
    sc.block.keys.zeroize(3)
    sc.poll(fd.A_KEY_STATUS, 0x100FF, 0x00001)
    sc.idle(3000)
    sc.write(fd.A_KEY_CMD, (1 << 9) | 0)
    sc.block.keys.zeroize(0)
    sc.poll(fd.A_KEY_STATUS, 0x100FF, 0)
    job.record = {"SEQ": job.seq, "STATUS": fd.ST_ZEROIZED, "TAG": job.desc["TAG"],
                  "FRAME_TS": 0}
    slot = sc.next_slot()
    sc.poll(fd.A_CNT_RECORDS, 0xFFFFFFFF, sc.records)
    sc.expect(sc.record_words(job, slot), index)
    sc.idle(20000)
    sc.write(fd.A_IRQ_STATUS, 0x1F)
    sc.load_key(0)
    clean_job(sc, dict(desc, TAG=0x7501, SEG_LEN0=512, FP_SHIFT=auto_fp_shift(512),
                       MET_ADDR=MET_BASE + 0x1000), "span job after the zeroize")


def armed_job(sc, desc):
    job = sc.push(desc)
    if not sc.start(job):
        raise ValueError("tag %04x: the job does not arm, status %d" % (
            desc["TAG"], job.record["STATUS"]))
    return job


def recover(sc, tag, addr):
    """Reset, an access in the first cycle after it, then a clean span job."""
    sc.reset(5)
    sc.block = Block(sc.taps, sc.tpl0, sc.tpl1)
    sc.records = 0
    sc.irq_pending = False
    sc.read(fd.A_ID, fd.ID_VALUE)
    sc.read(fd.A_QUEUE, 0)
    sc.read(fd.A_MF_COMMIT, 0)
    sc.memory_mode()
    sc.setup()
    desc = host_job(span_job(1, [512], MET_ADDR=addr, SEED=0x100 * (tag & 0xF), TAG=tag),
                    sc.taps)
    clean_job(sc, desc, "span job after the reset")


@scenario("span_reset")
def _span_reset(sc):
    """Reset in mid-frame and while the span check runs, each followed by a clean job."""
    confine_taps(sc)
    sc.setup()
    sc.memory_mode(aw_ready=50, w_ready=50, b_delay=8)
    desc = host_job(span_job(1, [1024], window=1024, place_lag=200, MET_ADDR=MET_BASE,
                             TAG=0x7600), sc.taps)
    job = armed_job(sc, desc)
    frame = sc.frame_samples(job.desc, snr_db=5.0, path_lag=190.0)
    sc.poll(fd.A_STATUS, fd.STATUS_ARMED, fd.STATUS_ARMED)
    sc.start_frame(frame.x_i, frame.x_q, "R", 16)
    sc.note("reset in mid-frame")
    sc.idle(4000)
    recover(sc, 0x7601, MET_BASE + 0x1000)

    # Reset after the last pulse, while the first-path unit and the checker finish
    desc = dict(desc, TAG=0x7602, SEED=0x76200)
    job = armed_job(sc, desc)
    last = int(core.pulse_positions(job.desc)[0][-1])
    frame = sc.frame_samples(job.desc, snr_db=5.0, path_lag=190.0)
    sc.poll(fd.A_STATUS, fd.STATUS_ARMED, fd.STATUS_ARMED)
    sc.start_frame(frame.x_i, frame.x_q, "R", 16)
    sc.note("reset 1,300 cycles after the last pulse")
    sc.idle(16 + last // 2 + 1300)
    recover(sc, 0x7603, MET_BASE + 0x2000)
