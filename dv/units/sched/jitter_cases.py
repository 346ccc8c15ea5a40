#!/usr/bin/env python3
"""Residual spread sums of scheduler jobs, from the reference model.

For each job, writes its timing fields and the sums S1 of r_p >> 14 and S2 of
(r_p >> 14)^2 over the checked pulses, r_p in 2^-30 sample as
core.pulse_positions gives it:

    <name> <spacing> <nseg> <place> <window> <sts_offset> <len0..len3>
           <gap0..gap2> <drift> <s1> <s2>

Usage: jitter_cases.py OUT_FILE [--seed N] [--random-jobs N]
"""

import argparse
import random
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT))

from dv.model import core  # noqa: E402
from dv.model import fields as fd  # noqa: E402

DRIFT_MAX = 42950


def job(name, spacing=1, nseg=0, place=0, window=512, sts_offset=100, lengths=(500,),
        gaps=(0, 0, 0), drift=0):
    lengths = list(lengths) + [64] * (4 - len(lengths))
    desc = {name_: 0 for name_ in fd.DESC_FIELDS}
    desc.update({"SPACING": spacing, "NSEG": nseg, "PLACE": place, "WINDOW": window,
                 "STS_OFFSET": sts_offset, "DRIFT": drift,
                 "GAP0": gaps[0], "GAP1": gaps[1], "GAP2": gaps[2]})
    for index, length in enumerate(lengths):
        desc["SEG_LEN%d" % index] = length
    return name, desc


def directed():
    return [
        job("no_drift", drift=0),
        job("drift_one", spacing=0, lengths=(3000,), drift=1),
        job("plus_40ppm", spacing=2, nseg=3, lengths=(4096, 4096, 4096, 4096),
            gaps=(65535, 65535, 65535), sts_offset=65535, drift=DRIFT_MAX),
        job("minus_40ppm", spacing=0, nseg=3, lengths=(4096, 4096, 4096, 4096),
            gaps=(512, 0, 512), drift=-DRIFT_MAX),
        job("place_four", spacing=1, nseg=3, place=1, lengths=(700, 900, 520, 1100),
            gaps=(0, 512, 7), drift=31337),
        job("place_short", spacing=2, nseg=1, place=1, lengths=(4096, 64), gaps=(511, 0, 0),
            drift=-20001),
        job("shortest", spacing=0, lengths=(64,), drift=-1),
        job("half_sample", spacing=0, lengths=(129,), drift=1024),
        job("residual_at_minus_half", spacing=2, nseg=1, lengths=(1024, 1100), drift=16384),
    ]


def random_jobs(count, seed):
    rng = random.Random(seed)
    jobs = []
    for index in range(count):
        nseg = rng.randrange(4)
        jobs.append(job("random_%d" % index, spacing=rng.randrange(3), nseg=nseg,
                        place=rng.randrange(2) if nseg else 0,
                        window=256 + 128 * rng.randrange(7),
                        sts_offset=16 + rng.randrange(2000),
                        lengths=[64 + rng.randrange(1500) for _ in range(4)],
                        gaps=[rng.randrange(1024) if rng.randrange(2) else 0 for _ in range(3)],
                        drift=rng.randrange(-DRIFT_MAX, DRIFT_MAX + 1)))
    return jobs


def sums(desc):
    """S1 and S2 over the checked pulses, and JITTER checked against the model's."""
    _, resid, segment = core.pulse_positions(desc)
    used = segment != 0 if desc["PLACE"] else np.ones(len(resid), dtype=bool)
    count = int(np.count_nonzero(used))
    if count != fd.span_checked(desc):
        sys.exit("jitter_cases: checked pulse count disagrees with span_checked")
    r = resid[used] >> 14
    first = int(r.sum())
    second = int((r * r).sum())
    spread = second - core.per_pulse(first * first, core.recip_field(count), count)
    jitter = min(max(spread, 0) >> 24, core.JITTER_MAX)
    if jitter != core.jitter_field(resid[used], count):
        sys.exit("jitter_cases: the sums do not give the model's JITTER")
    return first, second, jitter


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("out")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--random-jobs", type=int, default=6)
    args = parser.parse_args()

    Path(args.out).parent.mkdir(parents=True, exist_ok=True)
    with open(args.out, "w") as out:
        for name, desc in directed() + random_jobs(args.random_jobs, args.seed):
            first, second, jitter = sums(desc)
            fields = [desc[key] for key in ("SPACING", "NSEG", "PLACE", "WINDOW", "STS_OFFSET",
                                            "SEG_LEN0", "SEG_LEN1", "SEG_LEN2", "SEG_LEN3",
                                            "GAP0", "GAP1", "GAP2", "DRIFT")]
            out.write("%s %s %d %d\n" % (name, " ".join(str(v) for v in fields), first, second))
            print("jitter_cases: %s N %d S1 %d S2 %d JITTER %d"
                  % (name, fd.span_checked(desc), first, second, jitter))


if __name__ == "__main__":
    main()
