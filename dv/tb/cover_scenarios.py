"""Inline scenarios for the job cover points."""

from dv.model import channel
from dv.model import fields as fd
from dv.model.vectors import auto_fp_shift, default_desc, scenario

# Drift and the gap after segment 1, in chips, for the drift and gap cross
DRIFT_GAPS = (
    (-20.0, 0), (-20.0, 600), (0.0, 0), (0.0, 600), (25.0, 0), (25.0, 600), (40.0, 100),
)


def checked_job(sc, desc, frame_kwargs, reason=None):
    """Run one job and make sure the model gives it a verdict, and the reason bit if named."""
    job, _ = sc.run_job(desc, frame_kwargs)
    record = job.record
    if record["STATUS"] not in (fd.ST_OK, fd.ST_NO_PATH):
        raise ValueError("job %04x ends with status %d" % (desc["TAG"], record["STATUS"]))
    if reason is not None and not record["REASON"] >> reason & 1:
        raise ValueError("job %04x misses reason bit %d" % (desc["TAG"], reason))
    return job


@scenario("cover_mix")
def _cover_mix(sc):
    """Phase and dispersion rejects, then two-segment jobs over drift and gap."""
    sc.setup()

    # Reject on block phase and on dispersion
    sc.note("phase reject, all 64 blocks must agree")
    desc = default_desc(WINDOW=256, SEG_LEN0=512, FP_SHIFT=auto_fp_shift(512), PHA_MIN=64,
                        TAG=0x7101, SEED=0x100)
    checked_job(sc, desc, {"snr_db": -8.0}, fd.RSN_PHASE)
    sc.note("dispersion reject, no outlying block allowed")
    desc = default_desc(WINDOW=256, SEG_LEN0=512, FP_SHIFT=auto_fp_shift(512), DISP_HI=0x10,
                        DISP_LO=0x08, DISP_MAX=0, TAG=0x7102, SEED=0x200)
    checked_job(sc, desc, {"snr_db": -8.0}, fd.RSN_DISPERSION)

    # Drift against the gap after segment 1
    for k, (ppm, gap) in enumerate(DRIFT_GAPS):
        drift, _ = channel.ppm_fields(ppm)
        sc.note("two segments at %+.1f ppm with a gap of %d chips" % (ppm, gap))
        desc = default_desc(WINDOW=256, NSEG=1, SEG_LEN0=128, SEG_LEN1=128, GAP0=gap,
                            DRIFT=drift, FP_SHIFT=auto_fp_shift(256), TAG=0x7110 + k,
                            SEED=0x300 + 0x10 * k)
        probe = sc.frame_samples(desc, snr_db=5.0, ppm=ppm)
        inc, phase = channel.nco_fields(probe)
        desc.update({"NCO_INC": inc, "NCO_PHASE0": phase})
        checked_job(sc, desc, {"snr_db": 5.0, "ppm": ppm})


@scenario("sat_count_limit")
def _sat_count_limit(sc):
    """A frame clipped almost everywhere, so SAT_CNT stops at its 16-bit limit."""
    sc.setup()
    desc = default_desc(WINDOW=512, NSEG=1, SEG_LEN0=4096, SEG_LEN1=4096,
                        FP_SHIFT=auto_fp_shift(8192), TAG=0x7120)
    job, _ = sc.run_job(desc, {"noise_sigma": 2000.0})
    if job.record["SAT_CNT"] < 0xFFFF:
        raise ValueError("%d saturated samples, below the limit" % job.record["SAT_CNT"])

    # CNT_SAT keeps counting past the record field's limit
    sc.read(fd.A_CNT_SAT, job.record["SAT_CNT"])
    sc.read(fd.A_CNT_FRAMES, 1)
