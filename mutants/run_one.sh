#!/usr/bin/env bash
# =============================================================================
# run_one.sh : build one mutant copy and run its test
# =============================================================================
set -uo pipefail
root=$1 out=$2 row=$3
IFS=$'\t' read -r id file line old new test < <(sed -n "${row}p" "$out/rows.tsv")
dir=$out/$id
rm -rf "$dir" && mkdir -p "$dir/src"
tar -C "$root" --exclude=./build -cf - rtl dv formal | tar -C "$dir/src" -xf -

if ! python3 "$root/mutants/apply.py" "$dir/src/$file" "$line" "$old" "$new"; then
  echo "GONE $id $file:$line"
  exit 0
fi

name=${test%%:*}
seed=${test##*:}
if [ "$name" = unit ]; then
  "$dir/src/dv/unit/$seed/run.sh" "$dir/build" > "$dir/run.log" 2>&1
  rc=$?
else
  echo "$name $seed" > "$dir/list"
  TEST_LIST="$dir/list" KNOWN_LIST=/dev/null BUILD_DIR="$dir/build" JOBS=1 \
    "$dir/src/dv/run_tests.sh" > "$dir/run.log" 2>&1
  rc=$?
fi

if grep -q "FAIL build" "$dir/run.log"; then
  echo "NOBUILD $id"
elif [ "$rc" -ne 0 ]; then
  echo "KILLED $id"
else
  echo "SURVIVED $id"
fi
