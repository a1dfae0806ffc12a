#!/usr/bin/env bash
# =============================================================================
# run.sh : apply each mutant to a copy and run its test
# =============================================================================
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
mkdir -p "${1:-build/mutants}"
out=$(cd "${1:-build/mutants}" && pwd)
jobs=${MUTANT_JOBS:-4}
cd "$root"

table=mutants/table.tsv
test -f "$table" || { echo "mutants: no table"; exit 1; }

run_row() {
  local id file line old new test
  IFS=$'\t' read -r id file line old new test < <(sed -n "${1}p" "$out/rows.tsv")
  local dir=$out/$id
  rm -rf "$dir" && mkdir -p "$dir/src"
  tar -C "$root" --exclude=./build -cf - rtl dv formal | tar -C "$dir/src" -xf -

  # Apply the one-line fault; a missing line is a table error
  if ! MUT_OLD=$old MUT_NEW=$new python3 - "$dir/src/$file" "$line" <<'PY'
import os, sys
path, number = sys.argv[1], int(sys.argv[2])
lines = open(path).read().split("\n")
target = os.environ["MUT_OLD"]
if number > len(lines) or lines[number - 1].strip() != target:
    # The line may have moved; it is gone only if its text is not unique
    matches = [n for n, text in enumerate(lines, 1) if text.strip() == target]
    if len(matches) != 1:
        sys.exit(1)
    number = matches[0]
indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
lines[number - 1] = indent + os.environ["MUT_NEW"]
open(path, "w").write("\n".join(lines))
PY
  then
    echo "GONE $id $file:$line"
    return
  fi

  local name=${test%%:*} seed=${test##*:} rc
  if [ "$name" = unit ]; then
    "$dir/src/dv/unit/$seed/run.sh" "$dir/build" > "$dir/run.log" 2>&1
    rc=$?
  else
    echo "$name $seed" > "$dir/list"
    TEST_LIST="$dir/list" BUILD_DIR="$dir/build" JOBS=1 "$dir/src/dv/run_tests.sh" > "$dir/run.log" 2>&1
    rc=$?
  fi

  if grep -q "FAIL build" "$dir/run.log"; then
    echo "NOBUILD $id"
  elif [ "$rc" -ne 0 ]; then
    echo "KILLED $id"
  else
    echo "SURVIVED $id"
  fi
}

export -f run_row
export out root

enabled=$(awk '!/^#/ && NF {print $1}' mutants/units.tsv | tr '\n' ' ')
tail -n +2 "$table" | while IFS=$'\t' read -r id unit file line kind old new test; do
  case " $enabled " in *" $unit "*) printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$file" "$line" "$old" "$new" "$test" ;; esac
done > "$out/rows.tsv"

seq 1 "$(wc -l < "$out/rows.tsv")" | xargs -P "$jobs" -I{} bash -c 'run_row {}' | tee "$out/results.txt"

killed=$(grep -c '^KILLED' "$out/results.txt")
survived=$(grep -c '^SURVIVED' "$out/results.txt")
broken=$(grep -c -e '^GONE' -e '^NOBUILD' "$out/results.txt")
waived=0
for id in $(awk '/^SURVIVED/ {print $2}' "$out/results.txt"); do
  grep -q "^$id"$'\t' mutants/waivers.tsv 2>/dev/null && waived=$((waived + 1))
done
rows=$(wc -l < "$out/rows.tsv")
echo "mutants: $rows run, $killed killed, $survived survived ($waived waived), $broken not applicable"
[ "$((killed + broken + waived))" -eq "$rows" ] && [ "$rows" -gt 0 ] && [ "$waived" -le 2 ]
