#!/usr/bin/env bash
# =============================================================================
# run.sh : apply each mutant to a copy and run its test
# =============================================================================
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
mkdir -p "${1:-build/mutants}"
out=$(cd "${1:-build/mutants}" && pwd)
jobs=${MUTANT_JOBS:-$(nproc)}
cd "$root"

# Every copy shares one object cache
export CCACHE_DIR=${CCACHE_DIR:-$root/build/ccache}

table=mutants/table.tsv
test -f "$table" || { echo "mutants: no table"; exit 1; }

enabled=$(awk '!/^#/ && NF {print $1}' mutants/units.tsv | tr '\n' ' ')
tail -n +2 "$table" | while IFS=$'\t' read -r id unit file line kind old new test; do
  case " $enabled " in *" $unit "*) printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$file" "$line" "$old" "$new" "$test" ;; esac
done > "$out/rows.tsv"
rows=$(wc -l < "$out/rows.tsv")

# -----------------------------------------------------------------------------
# Unmutated design
# -----------------------------------------------------------------------------

# Every mutant build starts from the objects of the unmutated design. The
# coverage build of the test list serves when MUTANT_BASE names it.
start=$SECONDS
if [ -n "${MUTANT_BASE:-}" ]; then
  base=$(cd "$MUTANT_BASE" && pwd)
  test -x "$base/obj/tb_top" || { echo "mutants: no build in $MUTANT_BASE"; exit 1; }
else
  base=$out/base
  if ! COVERAGE=1 TEST_LIST=/dev/null KNOWN_LIST=/dev/null BUILD_DIR="$base" JOBS="$jobs" \
      dv/run_tests.sh > "$out/base.log" 2>&1; then
    cat "$out/base.log"
    echo "mutants: the unmutated design does not build"
    exit 1
  fi
  echo "mutants: base build $((SECONDS - start)) s"
fi
export BASE_OBJ=$base/obj

# A kill counts only where the same test passes on the unmutated design
cut -f6 "$out/rows.tsv" | grep -v '^unit:' | sort -u | while IFS=: read -r name seed; do
  awk -v name="$name" -v seed="$seed" '$1 == name && $2 == seed {print; found = 1; exit}
    END {if (!found) print name, seed}' dv/tests/cases/top.list
done > "$out/reference.list"
if [ -z "${MUTANT_REFERENCE:-}" ]; then
  COVERAGE=1 TEST_LIST="$out/reference.list" KNOWN_LIST=/dev/null BUILD_DIR="$out/reference" JOBS=2 \
    dv/run_tests.sh > "$out/reference.log" 2>&1 &
  reference=$!
fi
proofs=()

# Equivalence proofs are rerun on the current design, because a proof of an
# older version says nothing about this one
for id in $(awk -F'\t' '$2 == "equivalent" {print $1}' mutants/waivers.tsv); do
  if grep -q "^$id"$'\t' "$out/rows.tsv"; then
    mutants/equiv/run.sh "$id" "$out/equiv" > "$out/equiv_$id.log" 2>&1 &
    proofs+=("$!:$id")
  fi
done

# -----------------------------------------------------------------------------
# Mutants
# -----------------------------------------------------------------------------

# Rows whose tests ran longest on the unmutated design start first
seconds_table=dv/tests/cases/test_seconds.tsv
for row in $(seq 1 "$rows"); do
  test=$(sed -n "${row}p" "$out/rows.tsv" | cut -f6)
  secs=$(awk -v key="${test/:/ }" '!/^#/ && $1 " " $2 == key {print $3; exit}' "$seconds_table" 2>/dev/null)
  echo "${secs:-0} $row"
done | sort -k1,1nr -k2,2n | awk '{print $2}' > "$out/order.txt"

xargs -P "$jobs" -I{} mutants/run_one.sh "$root" "$out" {} < "$out/order.txt" \
  | tee "$out/results.txt"

# MUTANT_REFERENCE names a finished run of the test list on the base build,
# whose logs then serve as the reference instead of a second run
if [ -n "${MUTANT_REFERENCE:-}" ]; then
  while read -r name seed _; do
    if [ "$(cat "$MUTANT_REFERENCE/logs/${name}_${seed}.log.verdict" 2> /dev/null)" = PASS ]; then
      echo "PASS $name $seed"
    else
      echo "FAIL $name $seed: no passing run in $MUTANT_REFERENCE"
    fi
  done < "$out/reference.list" > "$out/reference.log"
  echo "$(grep -c '^PASS' "$out/reference.log") passed, $(grep -c '^FAIL' "$out/reference.log") failed" \
    >> "$out/reference.log"
else
  wait "$reference"
fi
proven=" "
for proof in "${proofs[@]}"; do
  wait "${proof%%:*}" && proven+="${proof##*:} "
  cat "$out/equiv_${proof##*:}.log"
done
reference_ok=1
if ! grep -q ' 0 failed$' "$out/reference.log"; then
  grep -e '^FAIL' "$out/reference.log"
  echo "mutants: a mutant test fails on the unmutated design"
  reference_ok=0
fi

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------

killed=$(grep -c '^KILLED' "$out/results.txt")
survived=$(grep -c '^SURVIVED' "$out/results.txt")
broken=$(grep -c -e '^GONE' -e '^NOBUILD' "$out/results.txt")
unknown=$(grep -c '^NORESULT' "$out/results.txt")

# A survivor counts only if proved equivalent in this run or waived; at most two waivers
equivalent=0
waived=0
for id in $(awk '/^SURVIVED/ {print $2}' "$out/results.txt"); do
  kind=$(awk -F'\t' -v id="$id" '$1 == id {print $2}' mutants/waivers.tsv)
  case "$kind" in
    equivalent) case "$proven" in *" $id "*) equivalent=$((equivalent + 1)) ;; esac ;;
    waived) waived=$((waived + 1)) ;;
  esac
done
echo "mutants: $rows run, $killed killed, $survived survived ($equivalent equivalent, $waived waived), $broken not applicable, $unknown without a result"
[ "$reference_ok" -eq 1 ] && [ "$((killed + broken + equivalent + waived))" -eq "$rows" ] \
  && [ "$rows" -gt 0 ] && [ "$waived" -le 2 ]
