#!/usr/bin/env bash
# =============================================================================
# run.sh : age matrix proofs
# =============================================================================
#
# Usage: run.sh <work folder> [task ...]

set -euo pipefail

root="$(cd "$(dirname "$0")/../.." && pwd)"
mkdir -p "${1:?work folder}"
work="$(cd "$1" && pwd)"
shift
tasks=("$@")
if [ "${#tasks[@]}" -eq 0 ]; then
  tasks=(prove cover)
fi

cd "$root"
sby -f -j 2 --prefix "$work/age_matrix" formal/age_matrix/age_matrix.sby "${tasks[@]}"
