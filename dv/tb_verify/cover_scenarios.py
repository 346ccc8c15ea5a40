"""Verify scenarios for the job cover points."""

from dv.model import channel, verify
from dv.model import fields as fd
from dv.model.verify_vectors import MET_BASE, scenario, verify_desc

# Drift and the gap after segment 1, in chips, for the drift and gap cross
DRIFT_GAPS = ((-20.0, 0), (0.0, 0), (0.0, 100), (0.0, 600), (25.0, 0), (40.0, 0))


def checked_job(sc, desc, frame_kwargs, reason=None):
    """Run one job and make sure the model gives it status OK, and the reason bit if named."""
    sc.tuned(desc, **frame_kwargs)
    job = sc.simple_job(desc, frame_kwargs, pre=5, tail=7)
    if job.record["STATUS"] != fd.ST_OK:
        raise ValueError("job %04x ends with status %d" % (desc["TAG"], job.record["STATUS"]))
    if reason is not None and not job.record["REASON"] >> reason & 1:
        raise ValueError("job %04x misses reason bit %d" % (desc["TAG"], reason))
    return job


@scenario("cover_mix")
def _cover_mix(sc):
    """A dispersion reject, then two-segment jobs over drift and gap."""
    sc.setup()
    sc.set_gaps("random")

    # Reject on dispersion
    sc.note("dispersion reject, no outlying block allowed")
    desc = verify_desc(WINDOW=256, SEG_LEN0=512, FP_SHIFT=2, DISP_HI=0x10, DISP_LO=0x08,
                       DISP_MAX=0, EARLIEST=0x400000, TAG=0x7201, SEED=0x100, MET_EN=1,
                       MET_ADDR=MET_BASE)
    checked_job(sc, desc, {"snr_db": -8.0, "path_lag": 100.0}, fd.RSN_DISPERSION)

    # Drift against the gap after segment 1
    for k, (ppm, gap) in enumerate(DRIFT_GAPS):
        drift, _ = channel.ppm_fields(ppm)
        sc.note("two segments at %+.1f ppm with a gap of %d chips" % (ppm, gap))
        desc = verify_desc(WINDOW=256, NSEG=1, SEG_LEN0=128, SEG_LEN1=128, GAP0=gap,
                           DRIFT=drift, FP_SHIFT=2, EARLIEST=0x800000 + 0x100000 * k,
                           TAG=0x7210 + k, SEED=0x300 + 0x10 * k)
        checked_job(sc, desc, {"snr_db": 5.0, "ppm": ppm, "path_lag": 100.0})


@scenario("abort_sweep")
def _abort_sweep(sc):
    """Aborts of a bound job at four cycle offsets in a full-rate capture, so one
    lands while a data beat is still in the stream front end."""
    sc.setup()
    sc.set_gaps("full")
    for k in range(4):
        sc.note("abort %d cycles after the job runs" % (1000 + k))
        desc = verify_desc(WINDOW=256, SEG_LEN0=1024, FP_SHIFT=4, EARLIEST=0x200000 + 0x10000 * k,
                           TAG=0x7300 + k, SEED=0x1000 * (k + 1))
        sc.keep("sat_before", fd.A_CNT_SAT)
        job = sc.push_job(desc)
        x_i, x_q, _ = sc.frame(job.desc, 8, 0, sat=200, snr_db=5.0)
        sc.add(verify.capture(desc["EARLIEST"] - 8, x_i, x_q))
        sc.model.index = len(sc.beats)
        sc.flush()
        sc.poll(fd.A_STATUS, fd.STATUS_RUNNING, fd.STATUS_RUNNING)
        sc.idle(1000 + k)
        sc.write(fd.A_CTRL, 1)
        job.record = {"SEQ": job.seq, "STATUS": fd.ST_ABORTED, "TAG": desc["TAG"],
                      "FRAME_TS": desc["EARLIEST"]}
        sc.expect_cut_record(job)
        sc.write(fd.A_IRQ_STATUS, 0x1F)

    sc.note("the next job runs on a fresh capture")
    after = verify_desc(WINDOW=256, SEG_LEN0=256, FP_SHIFT=2, EARLIEST=0x300000, TAG=0x7310,
                        SEED=0x8000, MET_EN=1, MET_ADDR=MET_BASE)
    sc.simple_job(after, {"snr_db": 5.0})
