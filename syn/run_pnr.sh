#!/usr/bin/env bash
# =============================================================================
# run_pnr.sh : layout of each listed unit, then the sign-off checks
# =============================================================================
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
out=$(mkdir -p "${1:-build/pnr}" && cd "${1:-build/pnr}" && pwd)
units=$root/syn/pnr_units.txt
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow}"

export OPD_ROOT=$root
export TMPDIR=/tmp
export WORK_HOME=$out
export NUM_CORES=${NUM_CORES:-$(nproc)}

# The reason a unit has no report, for the check to print
fail() {
  echo "$2" > "$out/$1/failed"
  echo "pnr: $1: $2"
}

# One flow per unit, PNR_JOBS at a time. The detailed router of the larger
# units peaks at 12 to 19 GB, so two at once can exhaust a machine of 24 GB
# and the kernel then stops one of them. One at a time is the default.
run_unit() {
  local unit=${1:?a unit name} utilization=${2:?a utilization}
  shift 2

  # Words with = are flow settings, commas standing for spaces, and the rest
  # are top parameters
  local settings=() params=() word
  for word in "$@"; do
    if [[ $word == *=* ]]; then
      settings+=("${word//,/ }")
    else
      params+=("$word")
    fi
  done

  local flow=(make -C "$out" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk"
    DESIGN_NAME="$unit" DESIGN_NICKNAME="$unit" CORE_UTILIZATION="$utilization"
    VERILOG_TOP_PARAMS="${params[*]}" "${settings[@]}")
  # The flow rebuilds on changed files only, not on changed settings, so a
  # unit starts from an empty folder
  rm -rf "$out/$unit" "$out"/{logs,reports,results,objects}/asap7/"$unit"
  mkdir -p "$out/$unit"

  "${flow[@]}" synth > "$out/$unit/flow.log" 2>&1 \
    || { fail "$unit" "synthesis failed"; return; }

  # A unit past 40,000 cells needs about 18 GB to route, so it is stopped
  # here and fails the check instead of starving the machine.
  local cells
  cells=$(awk '$NF == "cells" { count = $1 } END { print count }' \
    "$out/reports/asap7/$unit/base/synth_stat.txt" 2>/dev/null)
  if [[ ! $cells =~ ^[0-9]+$ ]]; then
    fail "$unit" "no cell count in the synthesis report"
    return
  fi
  if ((cells > 40000)); then
    fail "$unit" "$cells cells, past the 40,000-cell limit"
    return
  fi

  "${flow[@]}" finish >> "$out/$unit/flow.log" 2>&1 \
    || { fail "$unit" "flow failed, see $unit/flow.log"; return; }
  RESULTS_DIR=$out/results/asap7/$unit/base openroad -exit -no_init "$root/syn/signoff.tcl" \
    > "$out/$unit/signoff.rpt" 2>&1 || { fail "$unit" "sign-off failed"; return; }
  echo "pnr: $unit done ($cells cells after synthesis)"
}
export -f run_unit fail
export root out

# PNR_UNITS lays out only the units it names, and the check still reads every
# unit of the list from this folder
for unit in ${PNR_UNITS:-}; do
  grep -q "^$unit " "$units" || echo "pnr: $unit is not in $(basename "$units")"
done
grep -v '^#' "$units" | awk -v only=" ${PNR_UNITS:-} " 'NF && (only ~ /^ *$/ || index(only, " " $1 " "))' \
  | xargs -r -P "${PNR_JOBS:-1}" -L 1 bash -c 'run_unit "$@"' _

python3 "$root/syn/check_pnr.py" "$out" "$units"
