#!/usr/bin/env bash
# =============================================================================
# run.sh : timing checker proof
# =============================================================================
#
# Usage: run.sh <work folder> [prove|full]

set -euo pipefail

root="$(cd "$(dirname "$0")/../.." && pwd)"
mkdir -p "${1:?work folder}"
work="$(cd "$1" && pwd)"
task="${2:-prove}"

cd "$root"
sby -f --prefix "$work/bank_timing" formal/bank_timing/bank_timing.sby "$task"
