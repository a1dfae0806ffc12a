#!/usr/bin/env bash
# =============================================================================
# run.sh
# Build and check the Murphi models
# =============================================================================
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
out=${1:-$root/build/model}
threads=${MODEL_THREADS:-2}
limit=300

for tool in rumur cc timeout; do
  if ! command -v "$tool" >/dev/null; then
    echo "model: $tool not found" >&2
    exit 2
  fi
done
mkdir -p "$out"

passed=0
failed=0

# ---------------------------------------------------------------------------
# Build one model and run it, expecting a pass or a named error
# ---------------------------------------------------------------------------
check() {
  local name=$1 source=$2 expect=$3
  local log=$out/$name.log status

  if ! rumur --quiet --deadlock-detection stuck --threads "$threads" \
      --pack-state off --set-capacity 134217728 \
      --output "$out/$name.c" "$source" >"$log" 2>&1 ||
     ! cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread >>"$log" 2>&1; then
    echo "FAIL $name (build, see $log)"
    failed=$((failed + 1))
    return
  fi

  local start=$SECONDS
  timeout "$limit" "$out/$name" >"$log" 2>&1
  status=$?
  local took=$((SECONDS - start))
  local states
  states=$(grep -Eo '[0-9]+ states' "$log" | tail -n 1)

  if [ "$status" -eq 124 ]; then
    echo "FAIL $name (over ${limit} s)"
    failed=$((failed + 1))
  elif [ -z "$expect" ]; then
    if [ "$status" -eq 0 ] && grep -q 'No error found' "$log"; then
      echo "PASS $name ($states, ${took} s)"
      passed=$((passed + 1))
    else
      echo "FAIL $name (see $log)"
      failed=$((failed + 1))
    fi
  elif [ "$status" -ne 0 ] && grep -qF "$expect" "$log"; then
    echo "PASS $name finds: $expect"
    passed=$((passed + 1))
  else
    echo "FAIL $name (expected: $expect, see $log)"
    failed=$((failed + 1))
  fi
}

# Clear one switch of a model, which must bring its counterexample back.
variant() {
  local model=$1 switch=$2 expect=$3
  local source=$out/${model}_no_$switch.m
  sed -E "s/^( *$switch *: *)true;/\1false;/" "$root/model/$model.m" >"$source"
  if ! grep -Eq "^ *$switch *: *false;" "$source"; then
    echo "FAIL ${model}_no_$switch (switch not found)"
    failed=$((failed + 1))
    return
  fi
  check "${model}_no_$switch" "$source" "$expect"
}

# ---------------------------------------------------------------------------
# Models with every decision in place
# ---------------------------------------------------------------------------
check ordering "$root/model/ordering.m" ""
check pipeline "$root/model/pipeline.m" ""

# ---------------------------------------------------------------------------
# Counterexamples
# ---------------------------------------------------------------------------
variant ordering SupersedeOnInsert "read returned a line it may not see"
variant ordering WarAfterWindow    "read returned a line it may not see"
variant pipeline WarAfterWindow    "read returned a line it may not see"
variant pipeline WarCamSeesFrees   "read-after-write mask points at older reads"
variant pipeline LinkClearOnCas    "chain link points at a freed slot"
variant pipeline FreeChecksPins    "forward hit points at its own write"

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
