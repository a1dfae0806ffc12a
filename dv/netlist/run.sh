#!/usr/bin/env bash
# =============================================================================
# run.sh : unit netlists in the RTL top and from X
# =============================================================================
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
out=$(mkdir -p "${1:-build/netlist}" && cd "${1:-build/netlist}" && pwd)
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow}"
export root out FLOW_HOME
export memory=${NETLIST_MEM_GB:-10} limit=${TEST_TIMEOUT:-7200}
launch=(${NETLIST_LAUNCH:-})
cd "$root"

# One variant per row, so a unit with several parameter sets gets one
# netlist module per set
variants=$(grep -v '^#' dv/netlist/units.txt | awk -v only=" ${NETLIST_UNITS:-} " \
  'NF && (only ~ /^ *$/ || index(only, " " $1 " ")) { print $1 "__" count[$1]++, $0 }')
[ -n "$variants" ] || { echo "netlist: no unit selected"; exit 1; }
mkdir -p "$out/units"
rm -rf "$out/resources.txt" "$out/smoke"

# Step under the memory limit, its wall time and peak memory recorded
step() {
  local name=$1 log=$2
  shift 2
  (ulimit -v $((memory * 1024 * 1024))
    /usr/bin/time -q -f "$name %e s %M kB" -a -o "$out/resources.txt" "$@") > "$log" 2>&1
}
export -f step

# =============================================================================
# Synthesis, flattening and reset from X, per variant
# =============================================================================

check_variant() {
  local variant=$1 unit=$2 dir=$out/units/$1 params=() data="" valid="" word
  shift 4
  for word in "$@"; do
    case $word in
      data=*) data=${word#data=} ;;
      valid=*) valid=${word#valid=} ;;
      *) params+=("$word") ;;
    esac
  done
  fail() { echo "$1" > "$dir/status"; echo "netlist: $variant $1"; }

  # NETLIST_REUSE=1 keeps the synthesis of an earlier run, which is valid
  # only for unchanged RTL and parameters
  local results=$dir/synth/results/asap7/$unit/base
  if [ "${NETLIST_REUSE:-0}" = 1 ] && [ -s "$dir/cells" ] && [ -f "$results/1_2_yosys.v" ]; then
    find "$dir" -mindepth 1 -maxdepth 1 ! -name synth ! -name cells ! -name synth.log -exec rm -rf {} +
  else
    rm -rf "$dir" && mkdir -p "$dir"
    step "$variant synth" "$dir/synth.log" env OPD_ROOT="$root" TMPDIR=/tmp WORK_HOME="$dir/synth" \
      NUM_CORES=1 make -C "$dir" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
      DESIGN_NAME="$unit" DESIGN_NICKNAME="$unit" VERILOG_TOP_PARAMS="${params[*]}" synth ||
      { fail "synthesis FAIL, see $dir/synth.log"; return; }
  fi
  local netlist=$results/1_2_yosys.v
  test -f "$netlist" || netlist=$results/1_synth.v
  test -f "$netlist" || { fail "no netlist in $results"; return; }
  awk '$NF == "cells" { count = $1 } END { print count }' \
    "$dir/synth/reports/asap7/$unit/base/synth_stat.txt" > "$dir/cells" 2> /dev/null

  UNIT=$unit VARIANT=$variant NETLIST=$netlist GATES=$dir/gates.v \
    step "$variant flatten" /dev/null env TMPDIR=/tmp \
    yosys -q -l "$dir/flatten.log" -c dv/netlist/flatten.tcl ||
    { fail "cell flattening FAIL, see $dir/flatten.log"; return; }

  awk -v variant="$variant" -v data=",$data," -v valid=",$valid," -f dv/netlist/bench.awk \
    "$dir/gates.v" > "$dir/dut.svh"
  for word in ${data//,/ } ${valid//,/ }; do
    grep -q "^ *output .*\b${word%\**};" "$dir/gates.v" || { fail "no output ${word%\**}"; return; }
  done

  step "$variant xcheck_build" "$dir/xcheck_build.log" iverilog -g2012 -o "$dir/xcheck.vvp" \
    -s tb_unit_x -I "$dir" syn/models/fakeregfile_*.sv "$dir/gates.v" dv/netlist/tb_unit_x.sv ||
    { fail "Icarus build FAIL, see $dir/xcheck_build.log"; return; }
  step "$variant xcheck_run" "$dir/xcheck.log" timeout "$limit" vvp -n "$dir/xcheck.vvp"
  grep -qx "xcheck: pass" "$dir/xcheck.log" || { fail "xcheck FAIL, see $dir/xcheck.log"; return; }
  echo pass > "$dir/status"
}
export -f check_variant

echo "$variants" | xargs -P "${NETLIST_JOBS:-2}" -L 1 bash -c 'check_variant "$@"' _

# =============================================================================
# Smoke with the netlists in place, one top-level build per group
# =============================================================================

# NETLIST_SMOKE=0 leaves the builds out, and the target then fails
groups=""
[ "${NETLIST_SMOKE:-1}" = 0 ] || groups=$(echo "$variants" | awk '!seen[$3]++ { print $3 }')
for group in $groups; do
  members=$(echo "$variants" | awk -v group="$group" '$3 == group')
  sizes=$(echo "$members" | awk '{ print $4 }' | sort -u)
  dir=$out/smoke/$group
  mkdir -p "$dir"
  if [ "$(echo "$sizes" | wc -l)" -ne 1 ]; then
    echo "FAIL, build mixes testbench sizes" > "$dir/result"
    continue
  fi

  # Each unit keeps its RTL header in a wrapper that picks the netlist of
  # its parameter set and stops elaboration on any other set
  cp rtl/opd_top.f "$dir/rtl.f"
  ls syn/models/fakeregfile_*.sv >> "$dir/rtl.f"
  for unit in $(echo "$members" | awk '{ print $2 }' | sort -u); do
    file=$(grep -l "^module $unit\b" rtl/*.sv)
    sed -i "\|^$file\$|d" "$dir/rtl.f"
    arrays=$(sed -n "/^module $unit\b/,/^ *);/p" "$file" | sed -nE \
      's/^[[:space:]]*(input|output)[^/]*[[:space:]]([A-Za-z_][A-Za-z0-9_]*)[[:space:]]*\[[^]]*\][[:space:]]*,?[[:space:]]*(\/\/.*)?$/\1:\2/p')
    { sed -n "/^module $unit\b/,/^ *);/p" "$file"
      echo "$members" | awk -v unit="$unit" '$2 == unit' |
        awk -v unit="$unit" -v arrays="$arrays" -f dv/netlist/wrapper.awk
      echo endmodule; } > "$dir/$unit.sv"
    echo "$dir/$unit.sv" >> "$dir/rtl.f"
    echo "$members" | awk -v unit="$unit" -v out="$out" '$2 == unit { print out "/units/" $1 "/gates.v" }' \
      >> "$dir/rtl.f"
  done

  # A build runs only when every one of its variants has a netlist
  missing=$(echo "$members" | while read -r variant _; do
    test -f "$out/units/$variant/gates.v" || echo "$variant"; done | paste -sd, -)
  if [ -n "$missing" ]; then
    echo "not run, no netlist for $missing" > "$dir/result"
    continue
  fi

  echo "smoke 1" > "$dir/tests.list"
  export RTL_LIST=$dir/rtl.f TEST_TIMEOUT=$limit TB_SIZES=$sizes TB_DEFINES=OPD_TB_NETLIST
  TEST_LIST=/dev/null step "$group tb_build" "$dir/build.log" "${launch[@]}" dv/run_tests.sh "$dir/tb" &&
    REUSE_BUILD=1 TEST_LIST=$dir/tests.list step "$group tb_run" "$dir/test.log" dv/run_tests.sh "$dir/tb"
  if grep -qsx "1 passed, 0 failed" "$dir/test.log"; then
    echo pass > "$dir/result"
  else
    echo "FAIL, see $dir/build.log and $dir/test.log" > "$dir/result"
  fi
done

# =============================================================================
# Summary
# =============================================================================

status=0
while read -r variant unit group sizes _; do
  cells=$(cat "$out/units/$variant/cells" 2> /dev/null)
  xcheck=$(cat "$out/units/$variant/status" 2> /dev/null || echo "no result")
  smoke=$(cat "$out/smoke/$group/result" 2> /dev/null || echo "no result")
  [ "$xcheck" = pass ] && [ "$smoke" = pass ] || status=1
  printf 'netlist: %-22s %-8s %-6s %8s cells  xcheck %s  smoke %s\n' \
    "$variant" "$group" "$sizes" "${cells:-?}" "$xcheck" "$smoke"
done <<< "$variants"
sed 's/^/netlist: /' "$out/resources.txt"
echo "netlist: $([ $status -eq 0 ] && echo pass || echo FAIL)"
exit $status
