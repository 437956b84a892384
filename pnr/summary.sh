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
# figure VARIABLE KEY sets VARIABLE in this shell, so that a missing figure
# adds its reason.
figure() {
  local value
  value=$(awk -v key="$2" '$1 == "signoff" && $2 == key { print $3 }' "$folder/signoff.log" 2> /dev/null | tail -n 1)
  if [[ -z $value ]]; then
    reasons+=("no $2")
    value=missing
  fi
  printf -v "$1" '%s' "$value"
}

synth_cells=$(sed -nE 's/^[a-z0-9_]+ cells=([0-9]+) .*/\1/p' "$folder/synth.txt" 2> /dev/null | head -n 1)
if [[ -z $synth_cells ]]; then
  reasons+=("no synthesis cells")
  synth_cells=missing
fi
figure cells cells
figure macros macros
figure nets nets
figure unrouted unrouted_nets
figure drc drc_violations
figure unused unused_ports
figure untimed untimed_ports
figure setup_wc setup_WC
figure hold_wc hold_WC
figure setup_bc setup_BC
figure hold_bc hold_BC
figure drc_final drc_final
figure antenna antenna_violations
figure placement illegal_placement
figure wiring wiring_faults
figure clocks clocks
figure period clock_period
figure constraints constraint_faults
figure exceptions timing_exceptions

# at_most VALUE LIMIT: VALUE is a number no greater than LIMIT
at_most() {
  awk -v value="$1" -v limit="$2" 'BEGIN { exit !(value ~ /^-?[0-9]+(\.[0-9]+)?$/ && value + 0 <= limit + 0) }'
}

# Limits
# The clock limit is the 425 MHz target (2,353 ps).
# No timing exception is set, so one that is added must be listed here
# with its reason.
[[ $unrouted == 0 ]] || reasons+=("unrouted nets")
[[ $drc == 0 && $drc_final == 0 ]] || reasons+=("DRC violations")
[[ $antenna == 0 ]] || reasons+=("antenna violations")
[[ $placement == 0 ]] || reasons+=("illegal placement")
[[ $wiring == 0 ]] || reasons+=("wiring faults")
[[ $untimed == 0 ]] || reasons+=("ports without delays")
[[ $constraints == 0 ]] || reasons+=("unconstrained timing")
[[ $exceptions == 0 ]] || reasons+=("timing exceptions")
at_most 1 "$clocks" || reasons+=("no clock")
at_most "$period" 2353 || reasons+=("clock below 425 MHz")

# A slack of 1e30 or so is a corner with no path timed.
for slack in "$setup_wc" "$hold_wc" "$setup_bc" "$hold_bc"; do
  if [[ $slack == -* ]] || ! at_most "$slack" 100000; then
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
printf ' setup_WC=%s hold_WC=%s setup_BC=%s hold_BC=%s' "$setup_wc" "$hold_wc" "$setup_bc" "$hold_bc"
printf ' drc_final=%s antenna=%s illegal_placement=%s wiring_faults=%s clock_period=%s constraint_faults=%s exceptions=%s' \
  "$drc_final" "$antenna" "$placement" "$wiring" "$period" "$constraints" "$exceptions"
printf ' equivalence=%s result=%s\n' "$equivalence" "$result"
