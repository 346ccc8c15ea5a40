#!/usr/bin/env python3
"""Build the verify testbench and run one model scenario on it."""

import argparse
import fcntl
import os
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, ROOT)

from dv.model import job_end_vectors  # noqa: E402,F401
from dv.model import ring_verify_vectors  # noqa: E402,F401
from dv.model import span_verify_vectors  # noqa: E402,F401
from dv.model import verify_vectors  # noqa: E402
from dv.tb_verify import cover_scenarios  # noqa: E402,F401
from dv.tb_verify import job_end_scenarios  # noqa: E402,F401

SIM_NAME = "verify_top"
VERDICT_LINES = ("TEST PASSED", "TEST FAILED")
ASSERTION_MARK = "Assertion failed"
TOP = "mrm_tbv_top"
FILE_LIST = os.path.join("rtl", "verify.f")


def fail(text):
    print("ERROR: %s" % text)
    print("TEST FAILED")
    return 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("scenario", nargs="?", choices=sorted(verify_vectors.SCENARIOS))
    parser.add_argument("--build-only", action="store_true",
                        help="build the testbench and run nothing")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--max-cycles", type=int, default=4000000)
    parser.add_argument("--build", default=os.path.join("build", "verify"),
                        help="build folder, relative to the repository root")
    args = parser.parse_args()
    if not args.scenario and not args.build_only:
        parser.error("name a scenario or give --build-only")
    os.chdir(ROOT)
    build = args.build

    # Vectors from the model
    run_name = "build" if args.build_only else "%s_s%d" % (args.scenario, args.seed)
    outdir = os.path.join(build, "vectors", run_name)
    if not args.build_only:
        print("generating vectors for %s, seed %d" % (args.scenario, args.seed), flush=True)
        verify_vectors.build(args.scenario, args.seed, outdir)

    # Design file list
    if not os.path.exists(FILE_LIST):
        return fail("%s does not exist, so the design cannot be built" % FILE_LIST)

    # Shared build, copied out under the lock so a rebuild never replaces a running binary
    # A coverage build gets its own folder, so it never replaces the plain one.
    # COVERAGE=functional builds with covergroups only.
    mode = os.environ.get("COVERAGE", "0")
    coverage = mode in ("1", "functional")
    suffix = {"1": "_cov", "functional": "_functional"}.get(mode, "")
    binary = os.path.join(build, "bin" + suffix, run_name, TOP)
    os.makedirs(os.path.dirname(binary), exist_ok=True)
    sim_dir = os.path.join(build, "sim" + suffix)
    files = "-f %s -f dv/tb_verify/tb.f" % FILE_LIST
    if mode == "functional":
        files = "--coverage-user " + files
    with open(os.path.join(build, ".build.lock"), "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        print("building the testbench against %s" % FILE_LIST, flush=True)
        make = ["make", "-s", "-f", "scripts/vsim.mk", "NAME=" + SIM_NAME, "SIM_DIR=" + sim_dir,
                "TOP=" + TOP, "FILES=" + files, "COVERAGE=%d" % (mode == "1"), "build"]
        # Compile the line and branch coverage build without optimization,
        # as the inline one is, because the level changes no coverage point
        if mode == "1":
            make.insert(-1, "QUICK=1")
        if subprocess.call(make) != 0:
            return fail("testbench build failed")
        shutil.copy2(os.path.join(sim_dir, "obj", TOP), binary)
    if args.build_only:
        print("testbench built")
        print("TEST PASSED")
        return 0

    # Run from random initial state
    command = [binary, "+verilator+rand+reset+2", "+verilator+seed+%d" % args.seed,
               "+vec=" + outdir, "+max_cycles=%d" % args.max_cycles]
    if coverage:
        command.append("+verilator+coverage+file+" + os.path.join(outdir, "coverage.dat"))
    print("running %s" % " ".join(command), flush=True)
    verdict = False
    stopped = False
    with subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                          text=True) as sim:
        for line in sim.stdout:
            print(line, end="", flush=True)
            verdict |= line.strip() in VERDICT_LINES
            stopped |= ASSERTION_MARK in line

    # Give a run that a failed assertion stopped its verdict, since the
    # testbench never reaches its own
    if stopped and not verdict:
        return fail("the simulation stopped at a failed assertion")
    return sim.returncode


if __name__ == "__main__":
    sys.exit(main())
