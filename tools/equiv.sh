#!/usr/bin/env bash
# =============================================================================
# equiv.sh : prove one netlist equal to its RTL
# =============================================================================
# Usage: tools/equiv.sh TOP OUTDIR NETLIST STAGES "LIBS" "FILELISTS" ["PARAMS"]
# Prints "equivalence TOP pass" or the reason it failed, and exits 1 unless
# the checker proved the netlist equal.
set -euo pipefail

top=$1
outdir=$2
netlist=$3
stages=$4
libs=$5
filelists=$6
params=${7:-}

# The checker refuses inputs in its own folder and paths through links, so
# everything is copied one folder below a real working folder.
rm -rf "$outdir"
mkdir -p "$outdir/in"
outdir=$(realpath "$outdir")
cp "$netlist" "$outdir/in/netlist.v"
cp -r "$stages" "$outdir/in/stages"

# -----------------------------------------------------------------------------
# Reference from the RTL
# -----------------------------------------------------------------------------
ref_args=(--top "$top" -o "$outdir/in/ref.v" --findings "$outdir/findings.txt")
for lib in $libs; do
  ref_args+=(--lib "$lib")
done
for filelist in $filelists; do
  ref_args+=(-f "$filelist")
done
for setting in $params; do
  ref_args+=(-G "$setting")
done
gatesyn ref "${ref_args[@]}" > "$outdir/ref.log" 2>&1 || {
  tail -n 20 "$outdir/ref.log" >&2
  echo "equivalence $top FAIL: no reference"
  exit 1
}

# An X of the reference stays free (golden_x), so the netlist must match it
# whatever value it takes, and no finding can make the proof weaker.
if grep -q '^stop ' "$outdir/findings.txt"; then
  echo "equivalence $top FAIL: the reference was refused"
  exit 1
fi

# -----------------------------------------------------------------------------
# Job and proof
# -----------------------------------------------------------------------------
lib_list=$(printf "'%s', " $libs)
cat > "$outdir/job.yaml" << JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/netlist.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
budget_wall_s: ${EQUIV_BUDGET_S:-1200}
report_json: 'report.json'
JOB

status=0
(cd "$outdir" && eqcheck --config job.yaml > eqcheck.log 2>&1) || status=$?
verdict=$(grep -oE 'Verdict: [A-Z_ -]+' "$outdir/eqcheck.log" | tail -n 1 || true)
if [[ $status -ne 0 ]]; then
  echo "equivalence $top FAIL: exit $status ${verdict:-no verdict}"
  exit 1
fi
echo "equivalence $top pass"
