#!/usr/bin/env python3
# =============================================================================
# mutants.py : draw and run one-line RTL faults
# =============================================================================

import argparse
import concurrent.futures
import csv
import glob
import hashlib
import os
import re
import shutil
import subprocess
import sys
import threading
import time

TABLE = "dv/mutants.tsv"
WAIVERS = "dv/mutants_waived.txt"
MAX_WAIVERS = 2
TEST_TIMEOUT = 1800
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test"]

# Share of the 30 faults per unit
SHARES = {
    "ingress": 5,
    "memport": 3,
    "admit": 4,
    "bank": 5,
    "miss": 5,
    "umon": 3,
    "alloc": 2,
    "ctrl": 3,
}

# Fixed operator list, tried in a rotated order per fault
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("bitand-to-bitor", r"(?<=\s)&(?=\s)", "|"),
    ("bitor-to-bitand", r"(?<=\s)\|(?=\s)", "&"),
    ("drop-not", r"!(?=[\w(])", ""),
    ("drop-invert", r"~(?=[\w(])", ""),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("plus-to-minus", r"(?<=\s)\+(?=\s)", "-"),
    ("minus-to-plus", r"(?<=\s)-(?=\s)", "+"),
    ("lt-to-le", r"(?<=\s)<(?=\s)", "<="),
    ("gt-to-ge", r"(?<=\s)>(?=\s)", ">="),
    ("ge-to-gt", r"(?<=\s)>=(?=\s)", ">"),
]

SKIP = re.compile(
    r"^\s*(//|module\b|endmodule|input\b|output\b|inout\b|wire\b|reg\b|localparam\b|parameter\b|"
    r"integer\b|genvar\b|`|\)|\(|begin\b|end\b|else\b|endcase|endgenerate|generate\b|default\b)"
)
CONTROL = re.compile(r"\bif\b|\bcase\b|\?|==|!=|&&|\|\||valid|ready|state|_en\b|count|full|empty")
# Bare "<=" of a nonblocking assignment must not read as a comparison
ASSIGN = re.compile(r"^\s*[\w\[\]:+\-*.` ]+\s*<=\s")


def unit_files(unit):
    return sorted(glob.glob(f"rtl/{unit}/*.v"))


def code_of(line):
    return line.split("//", 1)[0]


def applicable(text):
    body = code_of(text)
    found = []
    for name, pattern, replacement in OPERATORS:
        target = body
        prefix_len = 0
        if name in ("lt-to-le", "ge-to-gt", "gt-to-ge"):
            match = ASSIGN.match(body)
            if match:
                prefix_len = match.end()
                target = body[prefix_len:]
        if re.search(pattern, target):
            found.append((name, pattern, replacement, prefix_len))
    return found


def mutate(text, choice):
    name, pattern, replacement, prefix_len = choice
    body = code_of(text)
    rest = text[len(body):]
    head, tail = body[:prefix_len], body[prefix_len:]
    return head + re.sub(pattern, replacement, tail, count=1) + rest


def shuffled(items, seed):
    source = hashlib.sha256(seed.encode()).digest() * 4096
    path = os.path.join("build", "mutants", "random_source")
    os.makedirs(os.path.dirname(path), exist_ok=True)
    with open(path, "wb") as handle:
        handle.write(source)
    result = subprocess.run(
        ["shuf", "--random-source=" + path],
        input="\n".join(items) + "\n",
        stdout=subprocess.PIPE,
        text=True,
        check=True,
    )
    return [line for line in result.stdout.splitlines() if line]


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        lines = [line for line in handle if not line.startswith("#")]
        rows = list(csv.DictReader(lines, delimiter="\t"))
    return rows


def removed_lines():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        return [line for line in handle if line.startswith("# Left the table:")]


def removed_ids():
    return [int(number) for line in removed_lines() for number in re.findall(r"\bM(\d+)\b", line)]


def write_table(rows):
    removed = removed_lines()
    with open(TABLE, "w", newline="") as handle:
        handle.write("# Deliberate test bugs: one-line faults applied to a copy of the RTL, never to the product.\n")
        handle.writelines(removed)
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        for row in rows:
            writer.writerow(row)


def draw(args):
    rows = read_table()
    held = [row for row in rows if row["unit"] == args.unit]
    if held and not (args.top_up or args.files):
        sys.exit(f"{args.unit} already has rows; later draws only add rows for new units (or --top-up, --files)")
    taken = {f"{row['file']}:{row['line']}" for row in rows}
    paths = unit_files(args.unit)
    if args.files:
        paths = args.files.split(",")
        outside = [path for path in paths if path not in unit_files(args.unit)]
        if outside:
            sys.exit(f"not files of {args.unit}: " + ", ".join(outside))
    pools = {"control": [], "data": []}
    for path in paths:
        with open(path) as handle:
            for number, text in enumerate(handle, 1):
                text = text.rstrip("\n")
                if not text.strip() or SKIP.match(text) or not applicable(text):
                    continue
                if f"{path}:{number}" in taken:
                    continue
                kind = "control" if CONTROL.search(code_of(text)) else "data"
                pools[kind].append(f"{path}:{number}")
    # A top-up replaces rows whose lines are gone, keeping the control half.
    # A draw over named files adds rows on lines that were written after the
    # unit's share was drawn.
    if args.files:
        wanted = {"control": (args.count + 1) // 2, "data": args.count // 2}
        seed_suffix = f"-files-{args.files}"
    else:
        share = SHARES[args.unit]
        wanted = {"control": (share + 1) // 2, "data": share // 2}
        for row in held:
            wanted[row["kind"]] -= 1
        wanted = {kind: max(count, 0) for kind, count in wanted.items()}
        if not any(wanted.values()):
            sys.exit(f"{args.unit} holds its full share")
        seed_suffix = f"-top-up-{len(rows)}" if held else ""
    next_id = max([int(row["id"][1:]) for row in rows] + removed_ids() + [0]) + 1
    for kind in ("control", "data"):
        picks = shuffled(pools[kind], f"{args.unit}-{kind}{seed_suffix}")[: wanted[kind]]
        if len(picks) < wanted[kind]:
            sys.exit(f"{args.unit}: only {len(picks)} {kind} lines")
        for pick in picks:
            path, number = pick.rsplit(":", 1)
            with open(path) as handle:
                text = handle.read().splitlines()[int(number) - 1]
            choices = applicable(text)
            rotation = int(hashlib.sha256(pick.encode()).hexdigest(), 16) % len(choices)
            choice = choices[rotation]
            rows.append(
                {
                    "id": f"M{next_id:02d}",
                    "unit": args.unit,
                    "kind": kind,
                    "file": path,
                    "line": number,
                    "old": text.strip(),
                    "new": mutate(text, choice).strip(),
                    "test": args.test,
                }
            )
            next_id += 1
    write_table(rows)
    print(f"drew {sum(wanted.values())} faults for {args.unit}")


def locate(row):
    with open(row["file"]) as handle:
        lines = handle.read().splitlines()
    number = int(row["line"])
    if 0 < number <= len(lines) and lines[number - 1].strip() == row["old"]:
        return lines, number - 1
    matches = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    if len(matches) == 1:
        return lines, matches[0]
    # The text stands in several places and none at the recorded line: the
    # row's line number must be brought up to date by hand
    return lines, None


def named_tests(root, patterns):
    sys.path.insert(0, "scripts")
    import run_tests

    registered = run_tests.read_lists(os.path.join(root, "dv/tb/*/tests*.txt"))
    chosen = []
    for pattern in patterns.split(","):
        for test in registered:
            if run_tests.matches(test["name"], pattern) and test not in chosen:
                chosen.append(test)
    return chosen


def try_fault(row, command, build_command, known, proofs):
    start = time.time()
    state, why = fault_result(row, command, build_command, known, proofs)
    return state, why, time.time() - start


def fault_result(row, command, build_command, known, proofs):
    lines, index = locate(row)
    if index is None:
        return "LINE GONE", f"{row['file']}:{row['line']}"
    if row["id"] in proofs:
        import mutant_eqy

        proved = mutant_eqy.prove(row["id"], *proofs[row["id"]])
        return ("PROVED", "equivalent by eqy") if proved else ("NOT PROVED", "eqy found a difference or no answer")

    root = os.path.join("build", "mutants", row["id"])
    shutil.rmtree(root, ignore_errors=True)
    for folder in ("rtl", "dv", "scripts"):
        shutil.copytree(folder, os.path.join(root, folder))
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(os.path.join(root, row["file"]), "w") as handle:
        handle.write("\n".join(lines) + "\n")

    tests = named_tests(root, row["test"])
    if not tests:
        return "NO TEST", f"no registered test matches {row['test']}"
    if not builds(root, tests, build_command):
        return "BUILD ERROR", "no kill; the row leaves the table"

    # Tests run one at a time in the table's order and the first failure
    # ends the fault. A wall-clock time-out is no kill.
    sys.path.insert(0, "scripts")
    import run_tests

    logdir = os.path.join(root, "build", "mutant_logs")
    os.makedirs(logdir, exist_ok=True)
    passed = []
    unproven = []
    for test in tests:
        if test["name"] in known:
            continue
        _, ok, why, seconds, _ = run_tests.run_one(test, command, logdir, TEST_TIMEOUT, cwd=root)
        if ok or why == run_tests.TIMED_OUT:
            passed.append(test["name"])
        elif not passes_unchanged(test, command):
            unproven.append(test["name"])
        else:
            return "KILLED", f"by {test['name']} after {len(passed)} passing tests ({why})"
    summary = f"{len(passed)} tests pass: {' '.join(passed)}" if passed else "no test passes"
    if unproven:
        summary += f"; failing without the fault: {' '.join(unproven)}"
    return "SURVIVED", summary


# A test that fails on the unchanged RTL proves nothing against a fault, so a
# failure counts as a kill only once the same row passes without the fault.
# Each test runs unchanged at most once per call, in the job that needs it.
UNCHANGED = {}
UNCHANGED_LOCK = threading.Lock()


def passes_unchanged(test, command):
    import run_tests

    with UNCHANGED_LOCK:
        entry = UNCHANGED.setdefault(test["name"], {"lock": threading.Lock(), "ok": None})
    with entry["lock"]:
        if entry["ok"] is None:
            logdir = os.path.join("build", "mutants", "unchanged")
            os.makedirs(logdir, exist_ok=True)
            _, ok, _, _, _ = run_tests.run_one(test, command, logdir, TEST_TIMEOUT)
            entry["ok"] = ok
        return entry["ok"]


def run(args):
    rows = [row for row in read_table() if row["unit"] in args.units]
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids.split(",")]
    if args.test:
        for row in rows:
            row["test"] = args.test
    if not rows:
        sys.exit("no faults for " + " ".join(args.units))
    waivers = read_waivers()
    sys.path.insert(0, "scripts")
    import mutant_eqy
    import run_tests

    known = run_tests.read_reasons("dv/known_failures.txt")
    proofs = {fault: (module, builds) for fault, module, builds in mutant_eqy.read_proofs()}

    # The longest lists start first, and each fault holds one job
    rows.sort(key=lambda row: -len(row["test"]))
    killed = survived = waived = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(try_fault, row, args.command, args.build_command, known, proofs): row for row in rows}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            state, why, seconds = future.result()
            place = f"{row['file']}:{row['line']}"
            if state in ("KILLED", "PROVED"):
                killed += 1
            elif state == "SURVIVED" and row["id"] in waivers:
                state, why = "WAIVED", waivers[row["id"]]
                waived += 1
            else:
                survived += 1
            print(f"{row['id']}  {state:11} {place}  {seconds:6.0f} s  {why}", flush=True)
    print(f"mutants: {killed} killed or proved equivalent, {waived} waived, {survived} not killed")
    print(f"{killed + waived} passed, {survived} failed")
    sys.exit(1 if survived else 0)


def read_waivers():
    sys.path.insert(0, "scripts")
    import run_tests

    waivers = run_tests.read_reasons(WAIVERS)
    for name, reason in waivers.items():
        if not reason:
            sys.exit(f"waiver {name} has no reason")
    if len(waivers) > MAX_WAIVERS:
        sys.exit(f"{len(waivers)} waivers, at most {MAX_WAIVERS} allowed")
    return waivers


def builds(root, tests, command):
    seen = set()
    for test in tests:
        words = test["args"].split()
        key = (test["filelist"], test["top"], tuple(word for word in words if word.startswith("-G")))
        if key in seen:
            continue
        seen.add(key)
        result = subprocess.run(
            command.format(**test), shell=True, cwd=root, stdout=subprocess.PIPE, stderr=subprocess.STDOUT
        )
        if result.returncode != 0:
            return False
    return bool(seen)


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="verb", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("unit", choices=sorted(SHARES))
    draw_parser.add_argument("--test", required=True, help="test name or glob that must catch each fault")
    draw_parser.add_argument("--top-up", action="store_true", help="replace rows of the unit whose lines are gone")
    draw_parser.add_argument("--files", default="", help="comma-separated files of the unit to draw from")
    draw_parser.add_argument("--count", type=int, default=2, help="faults drawn over --files")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("units", nargs="+")
    run_parser.add_argument("--command", default=os.environ.get("SIM_TEST_CMD", ""))
    run_parser.add_argument("--build-command", default=os.environ.get("SIM_BUILD_CMD", ""))
    run_parser.add_argument("--ids", default="", help="comma-separated fault IDs to run")
    run_parser.add_argument("--test", default="", help="tests to run instead of the table's, for trying a new test")
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2, help="faults run at once")
    args = parser.parse_args()
    if args.verb == "draw":
        draw(args)
    else:
        if not args.command or not args.build_command:
            sys.exit("no simulator command: SIM_TEST_CMD or SIM_BUILD_CMD is empty")
        run(args)


if __name__ == "__main__":
    main()
