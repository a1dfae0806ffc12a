#!/usr/bin/env bash
# =============================================================================
# run.sh : prove one mutant equivalent with eqy
# =============================================================================
set -uo pipefail
[ $# -eq 2 ] || { echo "usage: run.sh ID WORKDIR"; exit 2; }
id=$1
root=$(cd "$(dirname "$0")/../.." && pwd)
config=$root/mutants/equiv/$id.eqy
test -f "$config" || { echo "equiv: no $id.eqy"; exit 2; }

# Table row
row=$(awk -F'\t' -v id="$id" '$1 == id' "$root/mutants/table.tsv")
[ -n "$row" ] || { echo "equiv: $id not in table"; exit 2; }
IFS=$'\t' read -r _ _ file line _ old new _ <<< "$row"

# Gold and gate copies
mkdir -p "$2"
work=$(cd "$2" && pwd)/$id
rm -rf "$work" && mkdir -p "$work/gold" "$work/gate"
cp -r "$root/rtl" "$work/gold/"
cp -r "$root/rtl" "$work/gate/"
if ! python3 "$root/mutants/apply.py" "$work/gate/$file" "$line" "$old" "$new"; then
  echo "equiv: $id does not apply to $file"
  exit 2
fi
if cmp -s "$work/gold/$file" "$work/gate/$file"; then
  echo "equiv: $id left $file unchanged"
  exit 2
fi

# Proof
cd "$work"
eqy -f -j "${EQY_JOBS:-2}" -d eqy "$config" > eqy.log 2>&1
rc=$?
if [ "$rc" -eq 0 ] && [ -f eqy/PASS ]; then
  echo "PROVEN $id"
  exit 0
fi
echo "NOT PROVEN $id (see $work/eqy.log)"
exit 1
