#!/usr/bin/env python3
# =============================================================================
# mutant_eqy.py : prove planted faults equivalent with eqy
# =============================================================================

import argparse
import os
import shutil
import signal
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import mutants  # noqa: E402

PROOFS = "dv/mutants_proved.txt"
TIMEOUT = 1200

EQY_TEMPLATE = """[gold]
read_verilog -sv -I{root}/rtl/include -I{root}/rtl/ctrl -I{root}/rtl/common gold.v
chparam {params} {module}
prep -top {module}

[gate]
read_verilog -sv -I{root}/rtl/include -I{root}/rtl/ctrl -I{root}/rtl/common gate.v
chparam {params} {module}
prep -top {module}

# One partition for the whole module, because a partition for every output
# bit of a replicated unit runs for hours
[collect *]
group *

[strategy sby]
use sby
depth 5
engine smtbmc yices
"""


def read_proofs():
    proofs = []
    with open(PROOFS) as handle:
        for raw in handle:
            line = raw.split("#", 1)[0].strip()
            if line:
                fault, module, builds = line.split()
                proofs.append((fault, module, builds.split(";")))
    return proofs


def prove(fault, module, builds):
    rows = {row["id"]: row for row in mutants.read_table()}
    row = rows[fault]
    lines, index = mutants.locate(row)
    if index is None:
        print(f"{fault}  LINE GONE")
        return False
    gold = "\n".join(lines) + "\n"
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    gate = "\n".join(lines) + "\n"
    # The parameter builds are proved side by side
    runs = []
    for number, build in enumerate(builds):
        folder = os.path.abspath(os.path.join("build", "mutant_eqy", f"{fault}_{number}"))
        shutil.rmtree(folder, ignore_errors=True)
        os.makedirs(folder)
        with open(os.path.join(folder, "gold.v"), "w") as handle:
            handle.write(gold)
        with open(os.path.join(folder, "gate.v"), "w") as handle:
            handle.write(gate)
        params = " ".join(f"-set {item.replace('=', ' ')}" for item in build.split(",") if item)
        with open(os.path.join(folder, "proof.eqy"), "w") as handle:
            handle.write(EQY_TEMPLATE.format(root=os.getcwd(), module=module, params=params))
        process = subprocess.Popen(
            ["eqy", "-f", "proof.eqy"],
            cwd=folder,
            stdout=subprocess.PIPE,
            stderr=subprocess.STDOUT,
            text=True,
            start_new_session=True,
        )
        runs.append((build, process))
    ok = True
    for build, process in runs:
        # An undecided proof is no proof
        try:
            output, _ = process.communicate(timeout=TIMEOUT)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            output, _ = process.communicate()
            output += f"\nwall-clock time-out after {TIMEOUT} s\n"
        passed = process.returncode == 0 and "DONE (PASS" in output
        print(f"{fault}  {'PROVED' if passed else 'NOT PROVED'}  {module} {build}")
        ok = ok and passed
    return ok


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("faults", nargs="*", help="fault IDs, all listed proofs when none")
    args = parser.parse_args()
    proofs = [proof for proof in read_proofs() if not args.faults or proof[0] in args.faults]
    if not proofs:
        sys.exit("no proof listed")
    failed = [proof[0] for proof in proofs if not prove(*proof)]
    print(f"{len(proofs) - len(failed)} passed, {len(failed)} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
