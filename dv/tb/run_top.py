#!/usr/bin/env python3
"""Build the inline testbench and run one model scenario on it."""

import argparse
import fcntl
import os
import re
import shutil
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, ROOT)

from dv.model import job_end_vectors  # noqa: E402,F401
from dv.model import span_vectors  # noqa: E402,F401
from dv.model import vectors  # noqa: E402
from dv.tb import cover_scenarios  # noqa: E402,F401
from dv.tb import job_end_scenarios  # noqa: E402,F401
from dv.tb import ring_scenarios  # noqa: E402,F401

BUILD = os.path.join(ROOT, "build", "model")
SIM_NAME = "model_top"
FILE_LIST = os.path.join("rtl", "inline.f")
# COVERAGE=1 measures lines, branches and covergroups, COVERAGE=functional
# covergroups alone, which runs at nearly the plain speed
COVERAGE = os.environ.get("COVERAGE") in ("1", "functional")
FUNCTIONAL = os.environ.get("COVERAGE") == "functional"
LATENCY_LINE = re.compile(r"verdict latency (\d+) cycles from the last pulse of frame (\d+)")
VERDICT_LINES = ("TEST PASSED", "TEST FAILED")
ASSERTION_MARK = "Assertion failed"


def build_testbench(binary):
    """Build the shared testbench under its lock and copy it to binary."""
    os.makedirs(BUILD, exist_ok=True)
    # A build with covergroups only keeps its own folder
    name = SIM_NAME + "_functional" if FUNCTIONAL else SIM_NAME
    files = "-f %s -f dv/tb/tb.f" % FILE_LIST
    if FUNCTIONAL:
        files = "--coverage-user " + files
    with open(os.path.join(BUILD, ".build.lock"), "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        print("building the testbench against %s" % FILE_LIST, flush=True)
        make = ["make", "-s", "-f", "scripts/vsim.mk", "NAME=" + name, "TOP=mrm_tb_top",
                "FILES=" + files, "build"]
        # Compile the line and branch coverage build without optimization.
        # At -Os it took over 80 minutes, many times the run time of every
        # test on it, and the optimization level changes no coverage point.
        if COVERAGE and not FUNCTIONAL:
            make.insert(-1, "QUICK=1")
        if subprocess.call(make) != 0:
            return False
        if binary is not None:
            os.makedirs(os.path.dirname(binary), exist_ok=True)
            shutil.copy2(os.path.join("build", "sim", name, "obj", "mrm_tb_top"), binary)
    return True


def fail(text):
    print("ERROR: %s" % text)
    print("TEST FAILED")
    return 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("scenario", nargs="?", choices=sorted(vectors.SCENARIOS))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--max-cycles", type=int, default=4000000)
    parser.add_argument("--build-only", action="store_true",
                        help="build the shared testbench and stop")
    args = parser.parse_args()
    os.chdir(ROOT)

    # Shared build alone, for the test that the top-level tests wait for
    if args.build_only:
        if not build_testbench(None):
            return fail("testbench build failed")
        print("TEST PASSED")
        return 0
    if args.scenario is None:
        parser.error("a scenario is needed unless --build-only is given")

    # Vectors from the model
    run_name = "%s_s%d" % (args.scenario, args.seed)
    outdir = os.path.join(BUILD, "vectors", run_name)
    print("generating vectors for %s, seed %d" % (args.scenario, args.seed), flush=True)
    vectors.build(args.scenario, args.seed, outdir)

    # Design file list
    if not os.path.exists(FILE_LIST):
        return fail("%s does not exist, so the design cannot be built" % FILE_LIST)

    # Shared build, copied out so a rebuild never replaces a running binary
    binary = os.path.join(BUILD, "bin_functional" if FUNCTIONAL else "bin", run_name, "mrm_tb_top")
    if not build_testbench(binary):
        return fail("testbench build failed")

    # Run from random initial state, as the vsim recipe does
    command = [binary, "+verilator+rand+reset+2", "+verilator+seed+%d" % args.seed,
               "+vec=" + outdir, "+max_cycles=%d" % args.max_cycles]
    if COVERAGE:
        command.append("+verilator+coverage+file+" + os.path.join(outdir, "coverage.dat"))
    print("running %s" % " ".join(command), flush=True)
    start = time.time()
    latencies = {}
    verdict = False
    stopped = False
    with subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                          text=True) as sim:
        for line in sim.stdout:
            print(line, end="", flush=True)
            match = LATENCY_LINE.search(line)
            if match:
                latencies[int(match.group(2))] = int(match.group(1))
            verdict |= line.strip() in VERDICT_LINES
            stopped |= ASSERTION_MARK in line
    print("simulation took %.0f s" % (time.time() - start))
    summarize(outdir, latencies)

    # Give a run that a failed assertion stopped its verdict, since the
    # testbench never reaches its own
    if stopped and not verdict:
        return fail("the simulation stopped at a failed assertion")
    return sim.returncode


def summarize(outdir, latencies):
    """Print the verdict latency of each frame with its configuration, worst last."""
    labels = {}
    path = os.path.join(outdir, "labels.txt")
    if os.path.exists(path):
        with open(path) as text:
            for line in text:
                index, label = line.rstrip("\n").split(" ", 1)
                labels[int(index)] = label
    if not latencies:
        return
    print("verdict latency by frame, limit %d cycles:" % vectors.LATENCY_LIMIT)
    for index in sorted(latencies, key=lambda k: latencies[k]):
        print("  frame %3d  %5d cycles  %s" % (index, latencies[index],
                                               labels.get(index, "(no label)")))
    worst = max(latencies, key=lambda k: latencies[k])
    print("worst verdict latency %d cycles, frame %d: %s" % (
        latencies[worst], worst, labels.get(worst, "(no label)")))


if __name__ == "__main__":
    sys.exit(main())
