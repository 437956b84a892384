#!/usr/bin/env bash
# =============================================================================
# synth.sh : synthesize one unit and summarize its timing
# =============================================================================
# Usage: tools/synth.sh TOP FILELIST OUTDIR "LIBS" "BLACKBOXES" SDC
# Prints one line: TOP cells=N registers=N area=A slack_ps=S
set -euo pipefail

top=$1
filelist=$2
outdir=$3
libs=$4
blackboxes=$5
sdc=$6

mkdir -p "$outdir"

args=()
for lib in $libs; do args+=(--lib "$lib"); done
for box in $blackboxes; do args+=(--blackbox "$box"); done

gatesyn --top "$top" "${args[@]}" --threads "${SYNTH_THREADS:-$(nproc)}" --sdc "$sdc" \
  --same-polarity -o "$outdir/$top.v" -f "$filelist" > "$outdir/$top.log" 2>&1 || {
  tail -n 20 "$outdir/$top.log" >&2
  echo "$top synthesis failed" >&2
  exit 1
}

# Summary from the estimate note
line=$(grep -E 'FLOW-040' "$outdir/$top.log" || true)
cells=$(sed -nE 's/.*\] ([0-9]+) cells.*/\1/p' <<< "$line")
registers=$(sed -nE 's/.* ([0-9]+) of them registers.*/\1/p' <<< "$line")
area=$(sed -nE 's/.*area ([0-9.]+);.*/\1/p' <<< "$line")
if grep -q 'is met with' <<< "$line"; then
  slack=$(sed -nE 's/.*met with ([0-9]+) ps to spare.*/\1/p' <<< "$line")
elif grep -q 'is missed by' <<< "$line"; then
  slack=-$(sed -nE 's/.*missed by ([0-9]+) ps.*/\1/p' <<< "$line")
else
  slack=
fi
if [[ -z "$cells" || -z "$registers" || -z "$area" || -z "$slack" ]]; then
  echo "$top: timing summary not found in $outdir/$top.log" >&2
  exit 1
fi
path=$(grep -E 'FLOW-046' "$outdir/$top.log" | sed -nE 's/.*latest path runs (from .*); report_estimate.*/\1/p')
echo "$top cells=$cells registers=$registers area=$area slack_ps=$slack worst=\"$path\""
