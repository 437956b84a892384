#!/usr/bin/env bash
# =============================================================================
# summary.sh : one result line per routed block
# =============================================================================
# Usage: pnr/summary.sh NAME BUILD FOLDER
# A missing figure fails the block as surely as a bad one.
set -uo pipefail

name=$1
build=$2
folder=$3
reasons=()

if [[ -e $folder/failed ]]; then
  reasons+=("$(cat "$folder/failed")")
fi

# Sign-off figures
figure() {
  local value
  value=$(awk -v key="$1" '$1 == "signoff" && $2 == key { print $3 }' "$folder/signoff.log" 2> /dev/null | tail -n 1)
  if [[ -z $value ]]; then
    reasons+=("no $1")
    value=missing
  fi
  echo "$value"
}

synth_cells=$(sed -nE 's/^[a-z0-9_]+ cells=([0-9]+) .*/\1/p' "$folder/synth.txt" 2> /dev/null | head -n 1)
if [[ -z $synth_cells ]]; then
  reasons+=("no synthesis cells")
  synth_cells=missing
fi
cells=$(figure cells)
macros=$(figure macros)
nets=$(figure nets)
unrouted=$(figure unrouted_nets)
drc=$(figure drc_violations)
unused=$(figure unused_ports)
untimed=$(figure untimed_ports)
setup_wc=$(figure setup_WC)
hold_wc=$(figure hold_WC)
setup_bc=$(figure setup_BC)
hold_bc=$(figure hold_BC)

# Limits
[[ $unrouted == 0 ]] || reasons+=("unrouted nets")
[[ $drc == 0 ]] || reasons+=("DRC violations")
[[ $untimed == 0 ]] || reasons+=("ports without delays")
for slack in "$setup_wc" "$hold_wc" "$setup_bc" "$hold_bc"; do
  if [[ $slack == missing || $slack == -* ]]; then
    reasons+=("negative or missing slack")
    break
  fi
done

# Equivalence
if grep -q '^equivalence .* pass$' "$folder/equiv.txt" 2> /dev/null; then
  equivalence=pass
else
  equivalence=fail
  reasons+=("not proved equal")
fi

if [[ ${#reasons[@]} -eq 0 ]]; then
  result=pass
else
  result="FAIL ($(IFS=,; echo "${reasons[*]}"))"
fi

printf '%-8s build=%s synth_cells=%s cells=%s macros=%s nets=%s unrouted=%s drc=%s unused_ports=%s untimed_ports=%s' \
  "$name" "$build" "$synth_cells" "$cells" "$macros" "$nets" "$unrouted" "$drc" "$unused" "$untimed"
printf ' setup_WC=%s hold_WC=%s setup_BC=%s hold_BC=%s equivalence=%s result=%s\n' \
  "$setup_wc" "$hold_wc" "$setup_bc" "$hold_bc" "$equivalence" "$result"
