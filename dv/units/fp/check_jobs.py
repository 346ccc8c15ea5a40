#!/usr/bin/env python3
"""Compare the fp unit's results in a job file with the reference model."""

import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT))

from dv.model import core  # noqa: E402

U32 = (1 << 32) - 1
MIN_FRACTIONS = 3


def read_jobs(path):
    """Parse the job file into a list of jobs and the testbench's error count."""
    jobs = []
    tb_errors = None
    job = None
    for line in Path(path).read_text().splitlines():
        words = line.split()
        if not words:
            continue
        key, values = words[0], words[1:]
        if key == "job":
            job = {"name": values[0]}
            for field, text in zip(("WINDOW", "PLACE", "FP_SHIFT", "NF_LOG2", "THR_FACTOR",
                                    "SB_SPAN", "THR_MIN", "PK_LOG2"), values[1:]):
                job[field] = int(text)
            jobs.append(job)
        elif key == "tpl":
            job["tpl"] = [int(v) for v in values]
        elif key in ("seg1_i", "seg1_q", "final_i", "final_q"):
            job[key] = np.array([int(v) for v in values], dtype=np.int64)
        elif key == "place":
            job["place"] = [int(v) for v in values]
        elif key == "reset":
            job["reset"] = int(values[0])
        elif key == "abort":
            job["abort"] = int(values[0])
        elif key == "result":
            job["result"] = [int(v) for v in values]
        elif key == "end":
            tb_errors = int(values[0])
        else:
            raise ValueError("unknown line in %s: %s" % (path, line[:40]))
    return jobs, tb_errors


def descriptor(job):
    return {field: job[field] for field in ("WINDOW", "PLACE", "FP_SHIFT", "NF_LOG2",
                                            "THR_FACTOR", "SB_SPAN", "THR_MIN", "PK_LOG2")}


def check_job(job):
    """Return the mismatches of one job and whether its fit has a fraction."""
    errors = []
    desc = descriptor(job)
    tpl0, tpl1 = job["tpl"][:8], job["tpl"][8:]
    if job["PLACE"]:
        place = core.first_path(job["seg1_i"], job["seg1_q"], desc, tpl0, tpl1)
        seen, found, lag = job["place"]
        want_found = int(not place["NO_PATH"])
        want_lag = 0 if place["NO_PATH"] else place["L"]
        if not seen:
            errors.append("no placement")
        elif (found, lag) != (want_found, want_lag):
            errors.append("placement found %d lag %d, model %d lag %d"
                          % (found, lag, want_found, want_lag))
    if "reset" in job or "abort" in job:
        return errors, False
    if "result" not in job:
        return errors + ["no result"], False
    exp = core.first_path(job["final_i"], job["final_q"], desc, tpl0, tpl1)
    no_path, lag, q10, peak, floor, thr, cycles = job["result"]
    want = {
        "no path": int(exp["NO_PATH"]),
        "lag": 0 if exp["NO_PATH"] else exp["L"],
        "q10": 0 if exp["NO_PATH"] else exp["FP_Q10"],
        "peak": exp["PEAK_LAG"],
        "floor": min(exp["FLOOR"], U32),
        "thr": min(exp["THR"], U32),
    }
    got = {"no path": no_path, "lag": lag, "q10": q10, "peak": peak, "floor": floor, "thr": thr}
    for name, value in want.items():
        if got[name] != value:
            errors.append("%s = %d, model %d" % (name, got[name], value))
    fraction = not exp["NO_PATH"] and exp["FP_Q10"] % 1024 != 0
    return errors, fraction


def main():
    if len(sys.argv) != 2:
        print("usage: check_jobs.py <job file>")
        return 2
    jobs, tb_errors = read_jobs(sys.argv[1])
    if tb_errors is None:
        print("TEST FAILED: the job file has no end line, so the simulation did not finish")
        return 1
    failed = 0
    fractions = 0
    compared = 0
    for job in jobs:
        errors, fraction = check_job(job)
        fractions += fraction
        compared += "result" in job
        state = ("reset" if "reset" in job else "ended" if "abort" in job
                 else "ok" if not errors else "MISMATCH")
        print("fp check: %-22s W %4d PK_LOG2 %2d %s" % (job["name"], job["WINDOW"],
                                                        job["PK_LOG2"], state), flush=True)
        for error in errors:
            print("  %s: %s" % (job["name"], error))
        failed += bool(errors)
    print("fp check: %d jobs, %d compared with the model, %d mismatched, %d fits with a fraction"
          % (len(jobs), compared, failed, fractions))
    if fractions < MIN_FRACTIONS:
        print("fp check: fewer than %d fractional fits" % MIN_FRACTIONS)
        failed += 1
    if tb_errors or failed or not compared:
        print("TEST FAILED: %d testbench errors, %d jobs failed" % (tb_errors, failed))
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
