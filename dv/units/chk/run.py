#!/usr/bin/env python3
"""Build the checker testbench if needed, write one test's vectors and run it."""

import fcntl
import os
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
BUILD = ROOT / "build" / "chk"
HERE = Path(__file__).resolve().parent
COVERAGE = os.environ.get("COVERAGE") == "1"


def file_list(path):
    """Source files of a .f list, without its options."""
    return [line.strip() for line in (ROOT / path).read_text().splitlines()
            if line.strip() and not line.startswith(("+", "-", "//"))]


def sources():
    files = file_list("rtl/common/common.f") + file_list("rtl/common/macros_sim/macros_sim.f")
    files += file_list("rtl/chk/mrm_chk.f")
    files += ["dv/checkers/mrm_chk_checker.sv", "dv/checkers/mrm_chk_bind.sv",
              "dv/checkers/mrm_fifo_checker.sv", "dv/checkers/mrm_ram_checker.sv",
              "dv/checkers/mrm_ram_tiles_checker.sv", "dv/checkers/mrm_binds.sv"]
    # Bind the span path's checkers too, so its job-start and job-end rules run here
    for unit in ("span_path", "pairs", "alias", "span", "span_lag"):
        files += ["dv/checkers/mrm_chk_%s_checker.sv" % unit, "dv/checkers/mrm_chk_%s_bind.sv" % unit]
    files += ["dv/units/chk/tb_chk.sv"]
    return files


def build(delay_en):
    # Coverage builds keep their own folder so a plain build is never reused for them
    obj = BUILD / ("obj_delay%d%s" % (delay_en, "_cov" if COVERAGE else ""))
    binary = obj / "Vtb_chk"
    files = sources()
    newest = max(os.path.getmtime(ROOT / f) for f in files)
    BUILD.mkdir(parents=True, exist_ok=True)
    # Tests of one build may start together, so only one of them compiles
    with open(BUILD / ("%s.lock" % obj.name), "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if binary.exists() and os.path.getmtime(binary) > newest:
            return binary
        compile_testbench(delay_en, obj, files)
    return binary


def compile_testbench(delay_en, obj, files):
    # Use the markers of scripts/vsim.mk, so a failed build never counts as a failed test
    print("vsim: building tb_chk with DELAY_EN=%d%s" % (delay_en, ", coverage" if COVERAGE else ""),
          flush=True)
    cmd = ["verilator", "--binary", "--timing", "--assert", "-j", "2", "-Wno-fatal",
           "-Wno-lint", "-Wno-style", "--x-initial", "unique", "--x-assign", "unique",
           "-Irtl/include", "--top-module", "tb_chk", "-GDELAY_EN=%d" % delay_en,
           "--Mdir", str(obj), "-o", "Vtb_chk", "-CFLAGS", "-O1"]
    if COVERAGE:
        cmd += ["--coverage-line", "--coverage-user"]
    cmd += files
    subprocess.run(cmd, cwd=ROOT, check=True, stdout=subprocess.DEVNULL)
    print("vsim: build of tb_chk done", flush=True)


def main():
    test = sys.argv[1]
    seed = int(sys.argv[2]) if len(sys.argv) > 2 else 1
    delay_en = 0 if test in ("verify", "span_verify", "verify_end_at_done") else 1
    run_dir = BUILD / ("%s_%d" % (test, seed))
    run_dir.mkdir(parents=True, exist_ok=True)
    vectors = run_dir / "vectors.txt"
    print("writing vectors for %s, seed %d" % (test, seed), flush=True)
    subprocess.run([sys.executable, str(HERE / "chk_vectors.py"), test, str(seed), str(vectors)],
                   check=True)
    binary = build(delay_en)
    print("running %s" % test, flush=True)
    command = [str(binary), "+vectors=%s" % vectors, "+verilator+seed+%d" % seed,
               "+verilator+rand+reset+2"]
    if COVERAGE:
        command.append("+verilator+coverage+file+%s" % (run_dir / "coverage.dat"))
    result = subprocess.run(command, cwd=run_dir, text=True,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, timeout=300)
    print(result.stdout, end="")
    log = result.stdout.splitlines()
    passed = result.returncode == 0 and "TEST PASSED" in log and not any(
        "TEST FAILED" in line or "%Error" in line or "Assertion failed" in line for line in log)
    sys.exit(0 if passed else 1)


if __name__ == "__main__":
    main()
