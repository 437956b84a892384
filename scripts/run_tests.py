#!/usr/bin/env python3
# =============================================================================
# run_tests.py : run the registered tests and report a summary
# =============================================================================

import argparse
import concurrent.futures
import fnmatch
import glob
import os
import re
import signal
import subprocess
import sys
import tempfile
import threading
import time

SUMMARY = re.compile(r"^\s*(?:\w+:\s*)?(\d+) passed, (\d+) failed")
TIMED_OUT = "wall-clock time-out"
FAILURE_MARKS = re.compile(r"(assertion failed|Assertion failed|\bERROR\b|%Error|\$fatal|FATAL)")


def read_words(path):
    entries = []
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.split("#", 1)[0].strip()
            if line:
                entries.append((number, line))
    return entries


def read_reasons(path):
    reasons = {}
    if os.path.exists(path):
        for _, line in read_words(path):
            name, _, reason = line.partition(" ")
            reasons[name] = reason.strip()
    return reasons


def read_lists(pattern):
    tests = []
    for path in sorted(glob.glob(pattern)):
        for number, line in read_words(path):
            words = line.split()
            if len(words) < 5:
                sys.exit(f"{path}:{number}: expected name filelist top dut seed [args]")
            name, filelist, top, dut, seed = words[:5]
            tests.append(
                {
                    "name": name,
                    "filelist": filelist,
                    "top": top,
                    "dut": dut,
                    "seed": seed,
                    "args": " ".join(words[5:]),
                    "source": f"{path}:{number}",
                }
            )
    names = [test["name"] for test in tests]
    duplicates = sorted({name for name in names if names.count(name) > 1})
    if duplicates:
        sys.exit("duplicate test names: " + ", ".join(duplicates))
    return tests


def matches(name, patterns):
    return any(fnmatch.fnmatch(name, pattern) for pattern in patterns.split(","))


def judge(returncode, log):
    if TIMED_OUT in log:
        return False, "wall-clock time-out"
    if returncode != 0:
        return False, f"exit code {returncode}"
    summaries = [SUMMARY.match(line) for line in log.splitlines()]
    summaries = [match for match in summaries if match]
    if not summaries:
        return False, "no summary line"
    passed, failed = int(summaries[-1].group(1)), int(summaries[-1].group(2))
    if failed or not passed:
        return False, f"{passed} passed, {failed} failed"
    if FAILURE_MARKS.search(log):
        return False, "error or assertion message in the log"
    return True, f"{passed} checks"


def call(command, timeout, cwd=None):
    """Run a shell command in a group of its own and return its exit code,
    output, and the processor seconds of the command and its children."""
    with tempfile.TemporaryFile() as output:
        process = subprocess.Popen(
            command, shell=True, cwd=cwd, stdout=output, stderr=subprocess.STDOUT, start_new_session=True
        )
        expired = threading.Event()

        def stop():
            expired.set()
            os.killpg(process.pid, signal.SIGKILL)

        timer = threading.Timer(timeout, stop)
        timer.start()
        _, status, usage = os.wait4(process.pid, 0)
        timer.cancel()
        process.returncode = os.waitstatus_to_exitcode(status)
        output.seek(0)
        log = output.read().decode(errors="replace")
    returncode = process.returncode
    if expired.is_set():
        log += f"\n{TIMED_OUT} after {timeout} s\n"
        returncode = -1
    return returncode, log, usage.ru_utime + usage.ru_stime


def run_one(test, command, logdir, timeout, cwd=None):
    if not command:
        return test, False, "no simulator command for a start from X", 0.0, ""
    cmd = command.format(**test)
    logpath = os.path.join(logdir, test["name"] + ".log")
    start = time.time()
    returncode, log, cpu = call(cmd, timeout, cwd)
    seconds = time.time() - start
    with open(logpath, "w") as handle:
        handle.write("$ " + cmd + "\n" + log)
        handle.write(f"# {seconds:.1f} s wall, {cpu:.1f} s processor\n")
    ok, why = judge(returncode, log)
    return test, ok, why, seconds, logpath


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lists", default="dv/tb/*/tests*.txt")
    parser.add_argument("--known", default="dv/known_failures.txt")
    parser.add_argument("--filter", default="*", help="comma-separated globs over test names")
    parser.add_argument("--skip", default="", help="file of test name globs that another run takes, one a line")
    parser.add_argument("--logdir", default="build/test")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--command", default=os.environ.get("SIM_TEST_CMD", ""))
    parser.add_argument(
        "--x-command",
        default=os.environ.get("SIM_TEST_X_CMD", ""),
        help="command for tests whose dut is '-', which start from X",
    )
    args = parser.parse_args()

    if not args.command:
        sys.exit("no simulator command: SIM_TEST_CMD is empty")
    tests = [test for test in read_lists(args.lists) if matches(test["name"], args.filter)]
    if args.skip:
        skipped = ",".join(line for _, line in read_words(args.skip))
        taken = [test for test in tests if matches(test["name"], skipped)]
        tests = [test for test in tests if test not in taken]
        print(f"{len(taken)} tests left to the runs of {args.skip}", flush=True)
    if not tests:
        sys.exit("no test matches")
    known = read_reasons(args.known)
    os.makedirs(args.logdir, exist_ok=True)

    passed = failed = expected = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [
            pool.submit(
                run_one, test, args.x_command if test["dut"] == "-" else args.command, args.logdir, args.timeout
            )
            for test in tests
        ]
        for future in concurrent.futures.as_completed(futures):
            test, ok, why, seconds, logpath = future.result()
            if ok:
                passed += 1
                state = "PASS"
                if test["name"] in known:
                    state = "PASS (listed as a known failure)"
            elif test["name"] in known:
                expected += 1
                state = "KNOWN FAILURE"
                why += "; " + known[test["name"]]
            else:
                failed += 1
                state = "FAIL"
            print(f"{state:14} {test['name']:40} {seconds:7.1f} s  {why}  ({logpath})", flush=True)

    print(f"known failures: {expected}")
    print(f"{passed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
