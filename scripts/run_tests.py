#!/usr/bin/env python3
"""Test runner for dv/tests.txt."""

import argparse
import concurrent.futures
import errno
import fnmatch
import os
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
FAIL_MARKERS = ("TEST FAILED", "%Error", "%Fatal", "Assertion failed", "ASSERT FAILED")
DISK_FULL_MARKERS = ("No space left on device", "Disk quota exceeded")
# Free space below which a failed test is reported as failed on a full disk
LOW_DISK_MB = 100
PREFIXES = ("after", "timeout", "build")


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


def parse_command(command, default_timeout=None):
    """Split the leading after=, timeout= and build= words off a command.

    after=<test> waits until that test ends. The wait holds no worker, so a
    shared build that many tests need runs once, ahead of them, and its time
    never counts against their limits. timeout=<seconds> sets the test's own
    limit. build=<folder>[,<folder>] names build output that the test leaves
    and that --remove-builds deletes once the test and every test that names
    the same folder, or waits for one that does, have ended.
    Returns (command, after, timeout, build folders).
    """
    after, timeout, builds = None, default_timeout, []
    while True:
        word, _, rest = command.partition(" ")
        key, equals, value = word.partition("=")
        if not equals or key not in PREFIXES:
            break
        if key == "after":
            after = value
        elif key == "timeout":
            timeout = float(value)
        else:
            builds += [folder for folder in value.split(",") if folder]
        command = rest.lstrip()
    return command, after, timeout, builds


def split_timeout(command, default):
    """Return the bare command and its time limit.

    A test's own timeout= only raises the run's limit, so a longer
    --timeout, as the coverage run gives, also reaches the tests that set
    their own.
    """
    command, _, timeout, _ = parse_command(command, default)
    return command, max(default, timeout)


def split_after(command):
    """Return the bare command and the test it waits for, or None."""
    command, after, _, _ = parse_command(command)
    return command, after


def build_folders(command):
    """Folders that a test's build leaves behind.

    These are the build= folders and, for a scripts/vsim.mk test, the
    Verilator object folder of its BUILD_DIR (by default build/sim/<NAME>).
    """
    command, _, _, folders = parse_command(command)
    if "scripts/vsim.mk" in command:
        try:
            words = shlex.split(command)
        except ValueError:
            words = []
        settings = dict(word.split("=", 1) for word in words
                        if word.split("=", 1)[0] in ("NAME", "SIM_DIR", "BUILD_DIR"))
        if "NAME" in settings:
            sim_dir = settings.get("SIM_DIR", os.path.join("build", "sim", settings["NAME"]))
            folders = folders + [os.path.join(settings.get("BUILD_DIR", sim_dir), "obj")]
    return [os.path.normpath(folder) for folder in folders]


def folder_megabytes(path):
    """Size of the files below a folder, in MB."""
    total = 0
    for folder, _, names in os.walk(path):
        for name in names:
            try:
                total += os.lstat(os.path.join(folder, name)).st_size
            except OSError:
                pass
    return total / 1e6


def remove_folder(root, folder):
    """Delete a build folder below <root>/build; return its size in MB or None."""
    path = os.path.realpath(os.path.join(root, folder))
    if not path.startswith(os.path.join(os.path.realpath(root), "build") + os.sep):
        print(f"warning: not removing {folder}, which is outside build/", flush=True)
        return None
    if not os.path.isdir(path):
        return None
    size = folder_megabytes(path)
    shutil.rmtree(path, ignore_errors=True)
    return size


def free_megabytes(path):
    """Free space of the disk that holds path, in MB."""
    try:
        return shutil.disk_usage(path).free / 1e6
    except OSError:
        return float("nan")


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
        reason = f"could not start: {error}"
        if error.errno in (errno.ENOSPC, errno.EDQUOT):
            reason += f", THE DISK IS FULL ({free_megabytes(log_dir):.0f} MB free)"
        return reason, time.monotonic() - start, 0.0, False
    try:
        with open(log_path, encoding="utf-8", errors="replace") as log:
            text = log.read()
    except OSError as error:
        text = ""
        print(f"warning: cannot read {log_path}: {error}", flush=True)
    reason = judge(process.returncode, text)
    if reason:
        reason += disk_note(text, log_dir)
    return reason, time.monotonic() - start, cpu, True


def disk_note(text, log_dir):
    """Say so in a failure's reason when the disk was or is full."""
    free = free_megabytes(log_dir)
    for marker in DISK_FULL_MARKERS:
        if marker in text:
            return f", THE DISK IS FULL (the log says '{marker}', {free:.0f} MB free now)"
    if free < LOW_DISK_MB:
        return f", THE DISK IS NEARLY FULL ({free:.0f} MB free)"
    return ""


def own_failure(reason, log_path):
    """True when a failed test ended by itself with its own TEST FAILED line.

    Only such a failure can be the known issue that a test is listed for. A
    time-out, a process killed by a signal, a start failure or a log without
    a verdict fails the run, listed or not.
    """
    if reason.startswith("exit code "):
        code = int(reason.split()[2].rstrip(","))
        if code < 0 or code >= 128:
            return False
    elif not reason.startswith("log contains 'TEST FAILED'"):
        return False
    try:
        with open(log_path, encoding="utf-8", errors="replace") as log:
            return any(line.strip() == "TEST FAILED" for line in log)
    except OSError:
        return False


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
    parser.add_argument("--remove-builds", action="store_true",
                        default=os.environ.get("MRM_REMOVE_BUILDS") == "1",
                        help="delete each build folder once no test still needs it "
                        "(also set by MRM_REMOVE_BUILDS=1)")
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
    lowest_free = free_megabytes(args.log_dir)
    print(f"{lowest_free:.0f} MB free on the build disk", flush=True)

    # Pass the choice on, so the mutant run also frees its build output
    if args.remove_builds:
        os.environ["MRM_REMOVE_BUILDS"] = "1"
        print("build folders are deleted once no test needs them", flush=True)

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

    # Find the tests that need each build folder, with the tests that wait for them
    users = {}
    for name, command in tests:
        for folder in build_folders(command):
            users.setdefault(folder, set()).add(name)
    afters = {name: split_after(command)[1] for name, command in tests}
    for folder_users in users.values():
        grown = True
        while grown:
            grown = False
            for name, after in afters.items():
                if after in folder_users and name not in folder_users:
                    folder_users.add(name)
                    grown = True

    def release(name):
        """Delete the build folders that no test still needs."""
        for folder, folder_users in users.items():
            if name not in folder_users:
                continue
            folder_users.discard(name)
            if folder_users or not args.remove_builds:
                continue
            size = remove_folder(ROOT, folder)
            if size is not None:
                print(f"       removed {folder} ({size:.0f} MB)", flush=True)

    cpu_total = 0.0
    disk_full = []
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
            lowest_free = min(lowest_free, free_megabytes(args.log_dir))
            if reason and "DISK IS" in reason:
                disk_full.append(name)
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
            elif (name in known and started and
                  own_failure(reason, os.path.join(args.log_dir, name + ".log"))):
                known_failed.append(name)
                print(f"KNOWN  {name} ({seconds:.1f} s): {reason}, {cpu_text}; "
                      f"known issue: {known[name]}", flush=True)
            else:
                failed.append(name)
                if name in known:
                    reason += ", not counted as its known issue because the test did not end with its own verdict"
                print(f"FAIL   {name} ({seconds:.1f} s): {reason}, {cpu_text}", flush=True)
            release(name)

    for name in known_passed:
        print(f"*** known issue '{name}' now passes: remove it from dv/known_issues.txt ***")
    if known_failed:
        print(f"{len(known_failed)} known issues: {', '.join(sorted(known_failed))}")
    if failed:
        print(f"failed: {', '.join(sorted(failed))}")
    if disk_full:
        print(f"{len(disk_full)} tests failed on a full disk: {', '.join(sorted(disk_full))}")
    if not tests:
        print("no test was run")
    print(f"{free_megabytes(args.log_dir):.0f} MB free on the build disk at the end, "
          f"{lowest_free:.0f} MB at the lowest test end")
    print(f"CPU time of the run {cpu_total / 60:.1f} min ({cpu_total:.0f} s, user and system "
          "time of every test's processes)")
    print(f"{len(passed)} passed, {len(failed)} failed", flush=True)
    return 1 if failed or not_started or not tests else 0


if __name__ == "__main__":
    sys.exit(main())
