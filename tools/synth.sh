#!/usr/bin/env bash
# =============================================================================
# synth.sh : synthesize one top and summarize its timing
# =============================================================================
# Usage: tools/synth.sh TOP FILELIST OUTDIR "LIBS" SDC "MACRO_LISTS" ["UNITS"]
#        ["PARAMS"] [STAGES]
# Prints the totals, the cells of each module of UNITS and the latest paths.
set -euo pipefail

top=$1
filelist=$2
outdir=$3
libs=$4
sdc=$5
macro_lists=$6
units=${7:-}
params=${8:-}
stages=${9:-}

mkdir -p "$outdir"
log=$outdir/$top.log

gatesyn tools/synth.tcl "$top" "$outdir" "$sdc" "${SYNTH_THREADS:-2}" \
  "$macro_lists $filelist" "$libs" "$units" "$params" "$stages" > "$log" 2>&1 || {
  tail -n 20 "$log" >&2
  echo "$top synthesis failed" >&2
  exit 1
}

# -----------------------------------------------------------------------------
# Whole design, from the estimate note
# -----------------------------------------------------------------------------
# Only the note itself: other lines name FLOW-040 without brackets. A note
# that names a missed clock is read as a miss, even where it also gives a
# met estimate.
line=$(grep -F '[FLOW-040]' "$log" | tail -n 1 || true)
cells=$(sed -nE 's/.*\] ([0-9]+) cells.*/\1/p' <<< "$line")
registers=$(sed -nE 's/.* ([0-9]+) of them registers.*/\1/p' <<< "$line")
area=$(sed -nE 's/.*area ([0-9.]+);.*/\1/p' <<< "$line")
if grep -q 'missed' <<< "$line"; then
  slack=-$(sed -nE 's/.*missed by ([0-9]+) ps.*/\1/p' <<< "$line")
  [[ $slack != - ]] || slack=
elif grep -q 'is met with' <<< "$line"; then
  slack=$(sed -nE 's/.*met with ([0-9]+) ps to spare.*/\1/p' <<< "$line")
else
  slack=
fi
if [[ -z "$cells" || -z "$registers" || -z "$area" || -z "$slack" ]]; then
  echo "$top: timing summary not found in $log" >&2
  exit 1
fi
macros=$(grep -cE '^\s*(fakeram|fakeregfile)[0-9a-z_]+ ' "$outdir/$top.v" || true)
path=$(grep -E 'FLOW-046' "$log" | sed -nE 's/.*latest path runs (from .*); report_estimate.*/\1/p')
echo "$top cells=$cells registers=$registers macros=$macros area=$area slack_ps=$slack worst=\"$path\""

# -----------------------------------------------------------------------------
# Units and latest paths
# -----------------------------------------------------------------------------
grep -q '^SYNTH DONE' "$log" || {
  echo "$top: reports missing in $log" >&2
  exit 1
}

# Cells and macros of every copy of a kept module (copies gain a suffix)
for module in $units; do
  read -r copies unit_cells unit_macros < <(awk -v module="$module" '
    /^=== design hierarchy/ { inside = 0; next }
    /^=== / { inside = ($2 == module || index($2, module "__") == 1); if (inside) copies++; next }
    inside && $3 == "cells" { cells += $1 }
    inside && $3 ~ /^(fakeram|fakeregfile)/ { macros += $1 }
    END { printf "%d %d %d\n", copies, cells, macros }' "$log")
  if [[ "$copies" == 0 ]]; then
    echo "$top: no cell figures for $module in $log" >&2
    exit 1
  fi
  echo "  $module copies=$copies cells=$unit_cells macros=$unit_macros"
done

# Latest paths of each kind, by the layout estimate
sed -nE 's/^Path from (.*) to (.*): starts at .*, slack (-?[0-9.]+)$/  path slack_ps=\3 from \1 to \2/p' "$log"
