#!/usr/bin/env python3
"""Compare the span beats of the fp unit in a job file with the reference model."""

import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT))

from dv.model import core  # noqa: E402
from dv.model import fields as fd  # noqa: E402

TAIL_MASK = (1 << 42) - 1
JOB_FIELDS = ("WINDOW", "SPACING", "FP_SHIFT", "NF_LOG2", "THR_FACTOR", "SB_SPAN", "THR_MIN",
              "PK_LOG2", "SPAN_EN", "ALIAS_DEPTH", "PRE_SPAN", "CHK_SPAN")
BEAT_FIELDS = ("first", "last", "end", "inside", "x_i", "x_q", "tail", "slope")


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
            job = {"name": values[0], "beats": []}
            for field, text in zip(JOB_FIELDS, values[1:]):
                job[field] = int(text)
            jobs.append(job)
        elif key in ("final_i", "final_q"):
            job[key] = np.array([int(v) for v in values], dtype=np.int64)
        elif key == "beat":
            job["beats"].append(dict(zip(BEAT_FIELDS, (int(v) for v in values))))
        elif key == "result":
            job["result"] = [int(v) for v in values]
        elif key == "abort":
            job["abort"] = int(values[0])
        elif key == "end":
            tb_errors = int(values[0])
        else:
            raise ValueError("unknown line in %s: %s" % (path, line[:40]))
    return jobs, tb_errors


def expected_beats(job, fpr):
    """Beats of the span pass from the model, in stream order."""
    desc = {field: job[field] for field in JOB_FIELDS}
    cir_i, cir_q = job["final_i"], job["final_q"]
    shift = desc["FP_SHIFT"]
    a_i = core.span_amplitude(cir_i, shift)
    a_q = core.span_amplitude(cir_q, shift)
    period = fd.spacing_samples(desc)
    depth = desc["ALIAS_DEPTH"]
    window = desc["WINDOW"]
    size = 2 * depth + 1
    beats = []
    negative = 0
    for k in range(-desc["PRE_SPAN"], desc["CHK_SPAN"] + 1):
        lag = fpr["L"] + k
        if 0 <= lag < window:
            x_i, x_q, inside = core.class_amplitudes(a_i, a_q, lag, period, depth)
            tail = core.class_tail(fpr["energy"], lag, period, depth, fpr["THR_FULL"],
                                   fpr["FLOOR_FULL"])
            slope = core.slope_energy(cir_i, cir_q, desc, lag) >> (2 * shift)
        else:
            x_i = x_q = np.zeros(size, dtype=np.int64)
            inside = np.zeros(size, dtype=bool)
            tail = slope = 0
        negative += tail < 0
        for j in range(size):
            last = j == size - 1
            beats.append({"first": int(j == 0), "last": int(last),
                          "end": int(last and k == desc["CHK_SPAN"]), "inside": int(inside[j]),
                          "x_i": int(x_i[j]), "x_q": int(x_q[j]),
                          "tail": (tail & TAIL_MASK) if last else 0,
                          "slope": slope if last else 0})
    return beats, negative


def check_job(job):
    """Return the mismatches of one job and its count of negative tails."""
    if "abort" in job:
        if job["beats"] and job["beats"][-1]["end"]:
            return ["the stream ended although the job was ended first"], 0
        return [], 0
    if "result" not in job:
        return ["no result"], 0
    desc = {field: job[field] for field in JOB_FIELDS}
    fpr = core.first_path(job["final_i"], job["final_q"], desc, [0] * 8, [0] * 8)
    no_path, lag, thr_full = job["result"]
    errors = []
    if no_path != int(fpr["NO_PATH"]):
        errors.append("no path %d, model %d" % (no_path, int(fpr["NO_PATH"])))
        return errors, 0
    if thr_full != fpr["THR_FULL"]:
        errors.append("fp_thr_full %d, model THR_FULL %d" % (thr_full, fpr["THR_FULL"]))
    if fpr["NO_PATH"] or not desc["SPAN_EN"]:
        if job["beats"]:
            errors.append("%d beats, none expected" % len(job["beats"]))
        return errors, 0
    if lag != fpr["L"]:
        errors.append("lag %d, model %d" % (lag, fpr["L"]))
        return errors, 0
    want, negative = expected_beats(job, fpr)
    got = job["beats"]
    if len(got) != len(want):
        errors.append("%d beats, model %d" % (len(got), len(want)))
    for index, (g, w) in enumerate(zip(got, want)):
        for field in BEAT_FIELDS:
            if g[field] != w[field]:
                errors.append("beat %d %s = %d, model %d" % (index, field, g[field], w[field]))
        if len(errors) > 8:
            break
    return errors, negative


def main():
    if len(sys.argv) != 2:
        print("usage: check_span.py <job file>")
        return 2
    jobs, tb_errors = read_jobs(sys.argv[1])
    if tb_errors is None:
        print("TEST FAILED: the job file has no end line, so the simulation did not finish")
        return 1
    failed = 0
    compared = 0
    beats = 0
    negative = 0
    for job in jobs:
        errors, low = check_job(job)
        negative += low
        compared += "result" in job and bool(job["beats"])
        beats += len(job["beats"])
        state = "ended" if "abort" in job else "ok" if not errors else "MISMATCH"
        print("fp span check: %-24s W %4d P %2d D %d PRE %2d CHK %d %4d beats %s"
              % (job["name"], job["WINDOW"], 8 << job["SPACING"], job["ALIAS_DEPTH"],
                 job["PRE_SPAN"], job["CHK_SPAN"], len(job["beats"]), state), flush=True)
        for error in errors:
            print("  %s: %s" % (job["name"], error))
        failed += bool(errors)
    print("fp span check: %d jobs, %d streams compared (%d beats), %d mismatched, "
          "%d tails below zero sent as 42-bit two's complement"
          % (len(jobs), compared, beats, failed, negative))
    if tb_errors or failed or not compared:
        print("TEST FAILED: %d testbench errors, %d jobs failed" % (tb_errors, failed))
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
