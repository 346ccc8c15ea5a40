#!/usr/bin/env python3
"""Test runner for dv/tests.txt."""

import argparse
import concurrent.futures
import fnmatch
import os
import signal
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
FAIL_MARKERS = ("TEST FAILED", "%Error", "%Fatal", "Assertion failed", "ASSERT FAILED")


def read_table(path):
    """Return (name, rest) pairs from a two-column file, skipping comments."""
    rows = []
    if not os.path.exists(path):
        return rows
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            parts = line.split(None, 1)
            if len(parts) < 2:
                sys.exit(f"{path}:{number}: expected '<name> <text>'")
            rows.append((parts[0], parts[1]))
    return rows


def split_timeout(command, default):
    """A command may start with timeout=<seconds> to raise its own limit.

    The run's limit stays the floor, so a longer --timeout, as the coverage
    run gives, also reaches the tests that set their own.
    """
    command, _ = split_after(command)
    if command.startswith("timeout="):
        value, rest = command.split(None, 1)
        return rest, max(default, float(value.split("=", 1)[1]))
    return command, default


def split_after(command):
    """A command may start with after=<test> to wait until that test ends.

    The wait holds no worker, so a shared build that many tests need runs
    once, ahead of them, and its time never counts against their limits.
    """
    if command.startswith("after="):
        value, rest = command.split(None, 1)
        return rest, value.split("=", 1)[1]
    return command, None


def judge(exit_code, log_text):
    """Return None on a pass, otherwise the reason for the failure."""
    if exit_code != 0:
        return f"exit code {exit_code}"
    for marker in FAIL_MARKERS:
        if marker in log_text:
            return f"log contains '{marker}'"
    if "TEST PASSED" not in (line.strip() for line in log_text.splitlines()):
        return "no 'TEST PASSED' line"
    return None


def run_one(name, command, log_dir, timeout, cwd=ROOT, env=None):
    """Run one test command; return (reason or None, seconds, started)."""
    reason, seconds, _, started = run_measured(name, command, log_dir, timeout, cwd, env)
    return reason, seconds, started


def run_measured(name, command, log_dir, timeout, cwd=ROOT, env=None):
    """Run one test command; return (reason or None, seconds, CPU seconds, started).

    The CPU time is user plus system time of the command and of every process
    below it that was waited for, as wait4 reports it when the command ends.
    """
    log_path = os.path.join(log_dir, name + ".log")
    start = time.monotonic()
    try:
        with open(log_path, "w", encoding="utf-8") as log:
            log.write(f"# {command}\n")
            log.flush()
            process = subprocess.Popen(command, shell=True, cwd=cwd, env=env, stdout=log,
                                       stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                       start_new_session=True)
            expired = threading.Event()

            # Stop the whole process group at the limit
            def stop():
                expired.set()
                try:
                    os.killpg(process.pid, signal.SIGKILL)
                except ProcessLookupError:
                    pass

            timer = threading.Timer(timeout, stop) if timeout else None
            if timer:
                timer.daemon = True
                timer.start()
            try:
                _, status, usage = os.wait4(process.pid, 0)
            finally:
                if timer:
                    timer.cancel()
            process.returncode = os.waitstatus_to_exitcode(status)
            cpu = usage.ru_utime + usage.ru_stime
            if expired.is_set() and process.returncode == -signal.SIGKILL:
                # A killed shell never waits for its children, so their time is lost
                return f"time-out after {timeout} s", time.monotonic() - start, cpu, True
    except OSError as error:
        return f"could not start: {error}", time.monotonic() - start, 0.0, False
    with open(log_path, encoding="utf-8", errors="replace") as log:
        reason = judge(process.returncode, log.read())
    return reason, time.monotonic() - start, cpu, True


def cpu_label(cpu, reason):
    """CPU time of one test as printed; a killed test's is only a lower bound."""
    if reason and reason.startswith("time-out"):
        return f"CPU at least {cpu:.1f} s"
    return f"CPU {cpu:.1f} s"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("patterns", nargs="*", help="run only tests matching these globs")
    parser.add_argument("-j", "--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=float, default=600.0, help="seconds per test")
    parser.add_argument("--exclude", action="append", default=[], help="glob of tests to skip")
    parser.add_argument("--tests", default=os.path.join(ROOT, "dv", "tests.txt"))
    parser.add_argument("--known", default=os.path.join(ROOT, "dv", "known_issues.txt"))
    parser.add_argument("--log-dir", default=os.path.join(ROOT, "build", "test"))
    args = parser.parse_args()

    tests = read_table(args.tests)
    known = dict(read_table(args.known))
    names = [name for name, _ in tests]
    if len(set(names)) != len(names):
        sys.exit("dv/tests.txt lists a test name twice")
    for name, command in tests:
        _, after = split_after(command)
        if after is not None and after not in names:
            sys.exit(f"dv/tests.txt: {name} waits for '{after}', which is not a test")
    for name in known:
        if name not in names:
            print(f"warning: known issue '{name}' is not in the test list")
    if args.patterns:
        tests = [t for t in tests if any(fnmatch.fnmatch(t[0], p) for p in args.patterns)]
    tests = [t for t in tests if not any(fnmatch.fnmatch(t[0], p) for p in args.exclude)]
    os.makedirs(args.log_dir, exist_ok=True)
    print(f"running {len(tests)} tests, {args.jobs} at a time, logs in {args.log_dir}",
          flush=True)

    passed, failed, not_started = [], [], []
    known_failed, known_passed = [], []
    selected = {name for name, _ in tests}
    waiting = {}
    ready = []
    for name, command in tests:
        _, after = split_after(command)
        job = (name,) + split_timeout(command, args.timeout)
        if after in selected:
            waiting.setdefault(after, []).append(job)
        else:
            ready.append(job)
    cpu_total = 0.0
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {pool.submit(run_measured, name, command, args.log_dir, limit): name
                   for name, command, limit in ready}
        while futures:
            done, _ = concurrent.futures.wait(futures,
                                              return_when=concurrent.futures.FIRST_COMPLETED)
            future = done.pop()
            name = futures.pop(future)
            for job_name, command, limit in waiting.pop(name, []):
                futures[pool.submit(run_measured, job_name, command, args.log_dir,
                                    limit)] = job_name
            reason, seconds, cpu, started = future.result()
            cpu_total += cpu
            cpu_text = cpu_label(cpu, reason)
            if not started:
                not_started.append(name)
            if reason is None:
                passed.append(name)
                if name in known:
                    known_passed.append(name)
                    print(f"PASS   {name} ({seconds:.1f} s) {cpu_text} but it is listed as a "
                          "known issue", flush=True)
                else:
                    print(f"PASS   {name} ({seconds:.1f} s) {cpu_text}", flush=True)
            elif name in known and started:
                known_failed.append(name)
                print(f"KNOWN  {name} ({seconds:.1f} s): {reason}, {cpu_text}; "
                      f"known issue: {known[name]}", flush=True)
            else:
                failed.append(name)
                print(f"FAIL   {name} ({seconds:.1f} s): {reason}, {cpu_text}", flush=True)

    for name in known_passed:
        print(f"*** known issue '{name}' now passes: remove it from dv/known_issues.txt ***")
    if known_failed:
        print(f"{len(known_failed)} known issues: {', '.join(sorted(known_failed))}")
    if failed:
        print(f"failed: {', '.join(sorted(failed))}")
    if not tests:
        print("no test was run")
    print(f"CPU time of the run {cpu_total / 60:.1f} min ({cpu_total:.0f} s, user and system "
          "time of every test's processes)")
    print(f"{len(passed)} passed, {len(failed)} failed", flush=True)
    return 1 if failed or not_started or not tests else 0


if __name__ == "__main__":
    sys.exit(main())
