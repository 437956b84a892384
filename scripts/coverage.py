#!/usr/bin/env python3
# =============================================================================
# coverage.py : line, branch and cover point figures in Verilator
# =============================================================================

import argparse
import collections
import concurrent.futures
import fnmatch
import glob
import os
import re
import shlex
import subprocess
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from run_tests import call, judge, matches, read_lists, read_reasons, read_words  # noqa: E402

VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "--coverage-line", "--coverage-user",
    "--x-assign", "unique", "--x-initial", "unique",
    "-Wno-fatal", "-Wno-lint", "-Wno-style", "-Irtl/include",
    "--output-split", "5000", "--output-split-cfuncs", "1000", "--output-groups", "24",
    "-MAKEFLAGS", "OPT_SLOW=-O0 OPT_FAST=-O1",
]
RUN_FLAGS = "+verilator+rand+reset+2"
POINT = re.compile(r"^C '(.*)' (\d+)$")
SUMMARY_ROW = "{:>16} {:>16}  {}"


# -----------------------------------------------------------------------------
# Lists, builds and runs
# -----------------------------------------------------------------------------
def model_key(test):
    words = test["args"].split()
    params = tuple(word for word in words if word.startswith("-G"))
    plusargs = " ".join(word for word in words if not word.startswith("-G"))
    return (test["filelist"], test["top"], params), plusargs


def build_model(key, directory, extra_files, jobs, timeout):
    filelist, top, params = key
    os.makedirs(directory, exist_ok=True)
    command = ["nice", "verilator", *VERILATOR_FLAGS, "-j", str(jobs), "-f", filelist, *extra_files,
               "--top-module", top, *params, "-Mdir", directory, "-o", "sim"]
    start = time.time()
    returncode, output, cpu = call(shlex.join(command), timeout)
    seconds = time.time() - start
    with open(os.path.join(directory, "build.log"), "w") as log:
        log.write("$ " + " ".join(command) + "\n" + output)
        log.write(f"# {seconds:.1f} s wall, {cpu:.1f} s processor\n")
    return returncode == 0 and os.path.exists(os.path.join(directory, "sim")), seconds, cpu


def run_test(test, plusargs, model, rundir, timeout):
    start = time.time()
    os.makedirs(rundir, exist_ok=True)
    datfile = os.path.join(os.path.abspath(rundir), "coverage.dat")
    if os.path.exists(datfile):
        os.remove(datfile)
    command = [os.path.abspath(model), f"+verilator+seed+{test['seed']}", RUN_FLAGS,
               f"+verilator+coverage+file+{datfile}", *plusargs.split()]
    returncode, log, cpu = call(shlex.join(command), timeout)
    with open(os.path.join(rundir, "run.log"), "w") as handle:
        handle.write("$ " + " ".join(command) + "\n" + log)
        handle.write(f"# {time.time() - start:.1f} s wall, {cpu:.1f} s processor\n")
    ok, why = judge(returncode, log)
    if not os.path.exists(datfile):
        ok, why = False, why + "; no coverage file"
    return ok, why, datfile, time.time() - start, cpu


# -----------------------------------------------------------------------------
# Coverage data
# -----------------------------------------------------------------------------
def read_points(path):
    points = collections.Counter()
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.rstrip("\n")
            if number == 1 and line.startswith("# SystemC::Coverage"):
                continue
            match = POINT.match(line)
            if not match:
                sys.exit(f"{path}:{number}: unparsed coverage line")
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
            if not {"f", "l", "t"} <= fields.keys():
                sys.exit(f"{path}:{number}: coverage point without file, line or type")
            if fields["t"] == "user":
                label = fields.get("h", "").rsplit(".", 1)[-1]
                key = ("user", fields["f"], fields["l"], label, "")
            else:
                key = (fields["t"], fields["f"], fields["l"], fields.get("n", "") + fields.get("o", ""),
                       fields.get("S", fields["l"]))
            points[key] += int(match.group(2))
    return points


def span(text):
    numbers = []
    for part in text.split(","):
        first, _, last = part.partition("-")
        numbers += range(int(first), int(last or first) + 1)
    return numbers


def read_exclusions(path):
    rules = []
    for number, line in read_words(path):
        target, _, rest = line.partition(" ")
        text, reason = None, rest.strip()
        if reason.startswith('"'):
            text, _, reason = reason[1:].partition('"')
        if not reason.strip():
            sys.exit(f"{path}:{number}: exclusion without a reason")
        name, _, lines = target.partition(":")
        rules.append({"name": name, "lines": span(lines) if lines else None, "used": False})

        # A line exclusion names the text it expects, so that it fails once the line moves
        if lines:
            with open(name) as source:
                numbered = source.read().splitlines()
            for line_number in rules[-1]["lines"]:
                if text is None or line_number > len(numbered) or text not in numbered[line_number - 1]:
                    sys.exit(f"{path}:{number}: {name}:{line_number} does not hold the quoted text")
    return rules


def excluded(rules, name, line):
    for rule in rules:
        if name.startswith(rule["name"]) and (rule["lines"] is None or line in rule["lines"]):
            rule["used"] = True
            return True
    return False


def figures(points, rules):
    line_state = {}
    branches = {}
    for (kind, name, line, tag, lines), count in points.items():
        if kind == "user":
            continue
        if excluded(rules, name, int(line)):
            continue
        if not name.startswith("rtl/"):
            sys.exit(f"coverage point outside rtl/ and not excluded: {name}:{line}")
        if kind == "branch":
            branches[(name, line, tag, lines)] = count > 0
        if kind == "line" or (kind == "branch" and "cond_" not in tag):
            for number in span(lines):
                if not excluded(rules, name, number):
                    line_state[(name, number)] = line_state.get((name, number), True) and count > 0
    return line_state, branches


def read_known_unhit(path):
    known = read_reasons(path)
    for label, reason in known.items():
        if not reason:
            sys.exit(f"{path}: {label}: known unhit cover point without a reason")
    return known


def check_cover_points(points, path, known_unhit=None):
    known_unhit = known_unhit or {}
    hits = collections.defaultdict(int)
    for (kind, _, _, label, _), count in points.items():
        if kind == "user":
            hits[label] += count
    failures = []
    listed = []
    rows = read_words(path)
    for _, line in rows:
        row, _, patterns = line.partition(" ")
        labels = [label for pattern in patterns.split() for label in hits if fnmatch.fnmatch(label, pattern)]
        if not patterns.strip() or patterns.strip() == "-":
            failures.append(f"{row}: no cover point written")
        elif not labels:
            failures.append(f"{row}: {patterns.strip()} not found in any build")
        else:
            failures += [f"{row}: {label} never hit" for label in sorted(set(labels))
                         if not hits[label] and label not in known_unhit]
            listed += [f"{row}: {label} never hit; {known_unhit[label]}" for label in sorted(set(labels))
                       if not hits[label] and label in known_unhit]
    return len(rows), failures, listed


# -----------------------------------------------------------------------------
# Builds, runs and merge
# -----------------------------------------------------------------------------
def run_suite(args, merged):
    registered = read_lists(args.lists)
    selection = [line for _, line in read_words(args.selection)]
    unmatched = [pattern for pattern in selection if not any(matches(test["name"], pattern) for test in registered)]
    if unmatched:
        sys.exit("coverage: no registered test matches " + ", ".join(unmatched))
    tests = [test for test in registered if matches(test["name"], ",".join(selection))]
    known = read_reasons(args.known)
    extra_files = sorted(glob.glob(os.path.join(args.coverage_dir, "*.vlt")))
    extra_files += sorted(glob.glob(os.path.join(args.coverage_dir, "*.sv")))

    # One model per file list, top and parameter set, the one with most tests
    # built first because its runs take longest
    load = collections.Counter(model_key(test)[0] for test in tests)
    models = {}
    for key, _ in load.most_common():
        models[key] = os.path.join(args.build, f"model_{len(models):02d}")
    print(f"coverage: {len(tests)} tests on {len(models)} models", flush=True)

    # Each model's tests start as soon as it is built
    broken = []
    failed = 0
    datfiles = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.builds) as builds, \
            concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as runs:
        waiting = {builds.submit(build_model, key, directory, extra_files, args.build_jobs, args.timeout): key
                   for key, directory in models.items()}
        running = {}
        while waiting or running:
            done, _ = concurrent.futures.wait([*waiting, *running], return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                if future in waiting:
                    key = waiting.pop(future)
                    built, seconds, cpu = future.result()
                    if not built:
                        broken.append(key)
                        print(f"BUILD FAIL     {key[1]} {' '.join(key[2])}  ({models[key]}/build.log)", flush=True)
                        continue
                    print(f"BUILT          {key[1]} {' '.join(key[2])}  {seconds:.0f} s, {cpu:.0f} s processor",
                          flush=True)
                    for test in tests:
                        test_key, plusargs = model_key(test)
                        if test_key == key:
                            rundir = os.path.join(args.build, "run", test["name"])
                            model = os.path.join(models[key], "sim")
                            running[runs.submit(run_test, test, plusargs, model, rundir, args.timeout)] = test
                else:
                    test = running.pop(future)
                    ok, why, datfile, seconds, cpu = future.result()
                    state = "PASS" if ok else "KNOWN FAILURE" if test["name"] in known else "FAIL"
                    failed += state == "FAIL"
                    if os.path.exists(datfile):
                        datfiles.append(datfile)
                    print(f"{state:14} {test['name']:40} {seconds:7.1f} s {cpu:7.1f} s processor  {why}", flush=True)
    if not datfiles:
        sys.exit(f"coverage: {len(broken)} builds and {failed} tests failed, and no run wrote coverage")

    # Merge and annotate what the runs wrote, so that a failed run still
    # leaves figures for the runs that passed
    subprocess.run(["verilator_coverage", "--write", merged, *sorted(datfiles)], check=True)
    subprocess.run(["verilator_coverage", "--annotate", os.path.join(args.build, "annotated"),
                    "--annotate-min", "1", merged], check=True, stdout=subprocess.DEVNULL)
    failures = []
    if broken:
        failures.append(f"{len(broken)} builds failed")
    if failed:
        failures.append(f"{failed} tests failed")
    return failures


# -----------------------------------------------------------------------------
# Figures over rtl/
# -----------------------------------------------------------------------------
def percent(hit, total):
    return f"{hit}/{total} {100.0 * hit / total:5.1f}%" if total else "-"


def report(args, merged, run_failures):
    points = read_points(merged)
    rules = read_exclusions(args.exclusions)
    line_state, branches = figures(points, rules)
    compiled = {name for name, _ in line_state}
    # Only procedural code carries line points, so a file of wiring alone has none
    missing = [name for name in sorted(glob.glob("rtl/**/*.v", recursive=True))
               if name not in compiled and not excluded(rules, name, 0) and "always" in open(name).read()]
    stale = [rule["name"] for rule in rules if rule["name"].startswith("rtl/") and not rule["used"]]

    per_file = collections.defaultdict(lambda: [0, 0, 0, 0])
    for (name, _), hit in line_state.items():
        per_file[name][0] += hit
        per_file[name][1] += 1
    for (name, *_), hit in branches.items():
        per_file[name][2] += hit
        per_file[name][3] += 1
    with open(os.path.join(args.build, "missed.txt"), "w") as handle:
        for name, number in sorted(key for key, hit in line_state.items() if not hit):
            handle.write(f"line   {name}:{number}\n")
        for name, line, tag, _ in sorted(key for key, hit in branches.items() if not hit):
            handle.write(f"branch {name}:{line} {tag}\n")

    print(SUMMARY_ROW.format("lines", "branches", "file"))
    for name, counts in sorted(per_file.items()):
        print(SUMMARY_ROW.format(percent(*counts[:2]), percent(*counts[2:]), name))
    lines_hit = sum(line_state.values())
    branch_hit = sum(branches.values())
    line_pct = 100.0 * lines_hit / max(1, len(line_state))
    branch_pct = 100.0 * branch_hit / max(1, len(branches))
    rows, cover_failures, cover_listed = check_cover_points(points, args.cover_points,
                                                            read_known_unhit(args.known_unhit))

    print(SUMMARY_ROW.format(percent(lines_hit, len(line_state)), percent(branch_hit, len(branches)), "rtl/"))
    unhit_rows = {f.split(':')[0] for f in cover_failures + cover_listed}
    print(f"cover points: {rows - len(unhit_rows)} of {rows} plan rows hit")
    for failure in cover_failures:
        print(f"  cover point: {failure}")
    for failure in cover_listed:
        print(f"  KNOWN UNHIT cover point: {failure}")
    for name in missing:
        print(f"  never elaborated: {name}")
    for name in stale:
        print(f"  exclusion matches nothing: {name}")

    for failure in run_failures:
        print(f"  run: {failure}")

    ok = (line_state and branches and line_pct >= args.target and branch_pct >= args.target
          and not cover_failures and not missing and not stale and not run_failures)
    print("coverage: " + ("pass" if ok else "FAIL") + f" (target {args.target:.0f}% of lines and branches)")
    sys.exit(0 if ok else 1)


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lists", default="dv/tb/*/tests.txt")
    parser.add_argument("--selection", default="dv/coverage/tests.txt")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--cover-points", default="dv/coverage/cover_points.txt")
    parser.add_argument("--coverage-dir", default="dv/coverage")
    parser.add_argument("--known", default="dv/known_failures.txt")
    parser.add_argument("--known-unhit", default="dv/coverage/known_unhit.txt")
    parser.add_argument("--build", default="build/coverage")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--builds", type=int, default=2, help="model builds at once")
    parser.add_argument("--build-jobs", type=int, default=3, help="compile jobs of each model build")
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--report", action="store_true", help="figures from the last merged data only")
    args = parser.parse_args()

    merged = os.path.join(args.build, "merged.dat")
    start = time.time()
    run_failures = []
    if not args.report:
        run_failures = run_suite(args, merged)
        print(f"coverage: builds and runs took {time.time() - start:.0f} s", flush=True)
    elif not os.path.exists(merged):
        sys.exit(f"coverage: {merged} is missing")
    report(args, merged, run_failures)


if __name__ == "__main__":
    main()
