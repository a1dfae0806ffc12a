#!/usr/bin/env bash
# =============================================================================
# run.sh : build and run the queue unit testbench
# =============================================================================
#
# Usage: dv/unit/cmd_queue/run.sh [build folder]

set -u
root=$(cd "$(dirname "$0")/../../.." && pwd)
here="$root/dv/unit/cmd_queue"
build=${1:-$root/build/unit_cmd_queue}
mkdir -p "$build"

. "$root/dv/unit/common.sh"

# Build
unit_build --timescale 1ns/1ps -y "$root/rtl" +incdir+"$here" \
  "$root/rtl/opd_pkg.sv" "$root/rtl/opd_regs_pkg.sv" "$here/tb_cq_pkg.sv" "$here/tb_cmd_queue.sv" \
  --top-module tb_cmd_queue

# Test, seed, configuration and extra plusargs
cases=(
  "r1_chain 1 3200"
  "r1_chain_urgent 1 3200"
  "r1_halves 1 3200"
  "r1_chain 11 rand"
  "urgent_chain 1 3200"
  "r5_retire 1 3200"
  "r5_retire 12 rand"
  "p1 1 3200"
  "p1 13 rand"
  "p2 1 3200"
  "p3 1 3200"
  "p3 14 rand"
  "o1 1 3200"
  "o1 15 rand"
  "s2 1 3200"
  "s2 16 rand"
  "maint 1 3200"
  "rand 1 3200"
  "rand 2 3200"
  "rand 3 3200"
  "rand 4 rand"
  "rand 5 rand"
  "rand 6 rand"
  "rand 7 rand"
  "rand 8 rand"
  "rand 9 rand"
  "lone 1 3200"
  "lone 2 rand +PAGE=0"
  "lone 12 rand"
  "lone 12 rand +RAS=20"
)

for entry in "${cases[@]}"; do
  read -r test seed cfg extra <<<"$entry"
  log="$build/${test}_${seed}_${cfg}.log"
  # shellcheck disable=SC2086
  run_sim 900 "$build/sim" +TEST="$test" +SEED="$seed" +CFG="$cfg" ${extra:-} >"$log" 2>&1
  grep -q "^PASS $test seed $seed" "$log"
  tally $? "$test seed $seed cfg $cfg ${extra:-}" "$test seed $seed cfg $cfg ${extra:-}" "$log"
  grep "^MEASURE" "$log" | sed 's/^/  /'
done

# Faults planted in the observed issue stream must be reported
for plant in drop_read dup_write bad_widx bad_row hit_prio miss_bank; do
  log="$build/plant_${plant}.log"
  run_sim 900 "$build/sim" +TEST=rand +SEED=1 +CFG=3200 +REQUESTS=800 +PLANT=$plant >"$log" 2>&1
  grep -q "^FAIL rand" "$log" && grep -q "ERROR" "$log"
  tally $? "planted $plant reported" "planted $plant not reported" "$log"
done

unit_summary
