#!/usr/bin/env bash
# =============================================================================
# run.sh : reduced-size netlist in the testbench and from X
# =============================================================================
set -euo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
out=$(mkdir -p "${1:-build/netlist}" && cd "${1:-build/netlist}" && pwd)
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow}"
lib=$FLOW_HOME/platforms/asap7/lib/NLDM
limit=${TEST_TIMEOUT:-7200}
memory=${NETLIST_MEM_GB:-8}
cd "$root"
models=(syn/models/fakeregfile_*.sv)
rm -f "$out"/{resources.txt,xcheck.log,xcheck_build.log,test.log}

# Each process is held to NETLIST_MEM_GB of address space, so one that
# outgrows the machine fails its step instead of starving other work
ulimit -v $((memory * 1024 * 1024))

# Wall time and peak memory of each step
measure() {
  local step=$1
  shift
  /usr/bin/time -f "$step %e s %M kB" -a -o "$out/resources.txt" "$@"
}

# =============================================================================
# Synthesis
# =============================================================================

# The reduced sizes are those of the small testbench build
small=$(awk '/^`ifdef OPD_TB_SIZES_SMALL/ { on = 1; next }
  on && /^`/ { exit }
  on && $1 == "localparam" { sub(";", "", $6); list = list sep $4 " " $6; sep = " " }
  END { print list }' dv/tb/tb_top.sv)
[ -n "$small" ] || { echo "netlist: no reduced sizes in dv/tb/tb_top.sv"; exit 1; }

# SYNTH_DIR reuses a synthesis folder. A folder without a record of its top
# parameters is taken to be the full-size one of make synth.
if [ -n "${SYNTH_DIR:-}" ]; then
  synth=$(cd "$SYNTH_DIR" && pwd)
  params=$(cat "$synth/top_params.txt" 2>/dev/null || true)
else
  synth=$out/synth
  params=$small
  mkdir -p "$synth"
  rm -f "$synth/top_params.txt"
  if ! OPD_ROOT=$root TMPDIR=/tmp WORK_HOME=$synth NUM_CORES=${NUM_CORES:-4} \
    measure synth make -C "$synth" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
    VERILOG_TOP_PARAMS="$params" synth > "$synth/flow.log" 2>&1; then
    tail -5 "$synth/flow.log"
    echo "netlist: synthesis FAIL, see $synth/flow.log"
    exit 1
  fi
  echo "$params" > "$synth/top_params.txt"
fi
case "$params" in
  "") sizes=full ;;
  "$small") sizes=small ;;
  *) echo "netlist: no testbench build has the sizes $params of $synth"; exit 1 ;;
esac
results=$synth/results/asap7/opd_top/base
netlist=$results/1_2_yosys.v
test -f "$netlist" || netlist=$results/1_synth.v
test -f "$netlist" || { echo "netlist: no synthesized netlist in $results"; exit 1; }
cells=$(awk '$NF == "cells" { count = $1 } END { print count }' \
  "$synth/reports/asap7/opd_top/base/synth_stat.txt" 2>/dev/null || true)
echo "netlist: ${cells:-unknown number of} cells in $netlist"

# =============================================================================
# Cell models
# =============================================================================

# Each cell becomes a small module with its typical-corner Liberty function,
# and the netlist keeps its hierarchy. Flattening the cells into the reduced
# netlist took Yosys past 8 GB.
cells_read=()
for file in "$lib"/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_TT_nldm_*.lib.gz "$lib"/asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib; do
  zcat -f "$file" > "$out/$(basename "${file%.gz}")"
  cells_read+=("read_liberty -ignore_miss_func $out/$(basename "${file%.gz}")")
done
if ! env TMPDIR=/tmp yosys -q -l "$out/cells.log" -p "$(printf '%s; ' "${cells_read[@]}") \
  write_verilog -noattr $out/asap7_cells.v" > /dev/null 2>&1; then
  echo "netlist: cell models FAIL, see $out/cells.log"
  exit 1
fi

# The testbench sets the size parameters, which the netlist no longer has.
# They are declared again with the synthesized values and left unused.
if [ -n "$params" ]; then
  declared=$(printf 'parameter %s = %s, ' $params)
  sed "0,/^module opd_top(/s//module opd_top #(${declared%, }) (/" "$netlist" > "$out/opd_top_gates.v"
  grep -q "^module opd_top #(" "$out/opd_top_gates.v" || { echo "netlist: no opd_top module in $netlist"; exit 1; }
else
  cp "$netlist" "$out/opd_top_gates.v"
fi

printf '%s\n' rtl/opd_pkg.sv rtl/opd_ecc_pkg.sv "${models[@]}" "$out/asap7_cells.v" "$out/opd_top_gates.v" \
  > "$out/gates.f"

# Both checks run, and either one fails the target
status=0

# =============================================================================
# Reset from X in Icarus
# =============================================================================

if measure xcheck_build iverilog -g2012 -o "$out/xcheck.vvp" -s tb_netlist_x -c "$out/gates.f" \
  dv/netlist/tb_netlist_x.sv > "$out/xcheck_build.log" 2>&1; then
  measure xcheck_run timeout "$limit" vvp -n "$out/xcheck.vvp" > "$out/xcheck.log" 2>&1 || true
  grep "^xcheck" "$out/xcheck.log" || true
else
  echo "netlist: Icarus build failed, see $out/xcheck_build.log"
fi
grep -qx "xcheck: pass" "$out/xcheck.log" 2> /dev/null || { echo "netlist: xcheck FAIL"; status=1; }

# =============================================================================
# One top-level test
# =============================================================================

# The build and the run are measured apart
printf 'smoke 1\n' > "$out/tests.list"
export RTL_LIST=$out/gates.f TEST_TIMEOUT=$limit TB_SIZES=$sizes
: > "$out/test.log"
if TEST_LIST=/dev/null measure tb_build dv/run_tests.sh "$out/tb" >> "$out/test.log" 2>&1; then
  REUSE_BUILD=1 TEST_LIST=$out/tests.list measure tb_run dv/run_tests.sh "$out/tb" >> "$out/test.log" 2>&1 || true
fi
tail -3 "$out/test.log"
grep -qx "1 passed, 0 failed" "$out/test.log" || { echo "netlist: test FAIL"; status=1; }

sed 's/^/netlist: /' "$out/resources.txt"
echo "netlist: $([ $status -eq 0 ] && echo pass || echo FAIL)"
exit $status
