#!/usr/bin/env bash
# =============================================================================
# run.sh : unit netlists in the RTL top and from X
# =============================================================================
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
out=$(mkdir -p "${1:-build/netlist}" && cd "${1:-build/netlist}" && pwd)
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow}"
export root out
export lib=$FLOW_HOME/platforms/asap7/lib/NLDM
export memory=${NETLIST_MEM_GB:-6}
export limit=${TEST_TIMEOUT:-7200}
launch=(${NETLIST_LAUNCH:-})
cd "$root"

# NETLIST_UNITS keeps only the units it names
rows=$(grep -v '^#' dv/netlist/units.txt | awk -v only=" ${NETLIST_UNITS:-} " \
  'NF && (only ~ /^ *$/ || index(only, " " $1 " "))')
[ -n "$rows" ] || { echo "netlist: no unit selected"; exit 1; }

# Each variant of a unit is named after its row, so one unit with several
# parameter sets gets one netlist module per set
variants=$(echo "$rows" | awk '{ count[$1]++; print $1 "__" count[$1] - 1, $0 }')

mkdir -p "$out/units"
rm -rf "$out/resources.txt" "$out/smoke"

# Wall time and peak memory of each step
measure() {
  local step=$1
  shift
  /usr/bin/time -q -f "$step %e s %M kB" -a -o "$out/resources.txt" "$@"
}
export -f measure

# =============================================================================
# Synthesis, cell flattening and reset from X, per variant
# =============================================================================

check_variant() {
  local variant=$1 unit=$2
  shift 4

  # Words with = are settings. data= names the data outputs that the X check
  # leaves out, and valid= the outputs of which it checks only the valid bit
  # at the top of each struct (NAME*N for N structs).
  local params=() data="" valid="" word dir=$out/units/$variant
  for word in "$@"; do
    case $word in
      data=*) data=${word#data=} ;;
      valid=*) valid=${word#valid=} ;;
      *) params+=("$word") ;;
    esac
  done
  fail() { echo "$1" > "$dir/status"; echo "netlist: $variant $1"; }

  # Synthesis by the flow with the project configuration. NETLIST_REUSE=1
  # keeps a finished synthesis of an earlier run in the same folder, which
  # is only valid for unchanged RTL and parameters.
  local synth=$dir/synth results=$dir/synth/results/asap7/$unit/base
  if [ "${NETLIST_REUSE:-0}" = 1 ] && [ -s "$dir/cells" ] && [ -f "$results/1_2_yosys.v" ]; then
    find "$dir" -mindepth 1 -maxdepth 1 ! -name synth ! -name cells ! -name synth.log -exec rm -rf {} +
  elif rm -rf "$dir" && mkdir -p "$dir" && ! (ulimit -v $((memory * 1024 * 1024))
    OPD_ROOT=$root TMPDIR=/tmp WORK_HOME=$synth NUM_CORES=1 \
      measure "$variant synth" make -C "$dir" -f "$FLOW_HOME/Makefile" \
      DESIGN_CONFIG="$root/syn/config.mk" DESIGN_NAME="$unit" DESIGN_NICKNAME="$unit" \
      VERILOG_TOP_PARAMS="${params[*]}" synth) > "$dir/synth.log" 2>&1; then
    fail "synthesis FAIL, see $dir/synth.log"
    return
  fi
  local netlist=$results/1_2_yosys.v
  test -f "$netlist" || netlist=$results/1_synth.v
  test -f "$netlist" || { fail "no netlist in $results"; return; }
  awk '$NF == "cells" { count = $1 } END { print count }' \
    "$synth/reports/asap7/$unit/base/synth_stat.txt" > "$dir/cells" 2> /dev/null

  # Every cell is replaced by its Liberty function and the hierarchy is
  # flattened. A cell left over has no function and fails the variant. The
  # wires left from the cell pins are purged, because they outnumber the
  # cells several times and slow both simulators.
  local cells_read=() file
  for file in "$lib"/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_TT_nldm_*.lib.gz \
    "$lib"/asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib; do
    cells_read+=("read_liberty -ignore_miss_func $file;")
  done
  if ! (ulimit -v $((memory * 1024 * 1024))
    TMPDIR=/tmp measure "$variant flatten" yosys -q -l "$dir/flatten.log" -p "${cells_read[*]}
      read_liberty -lib $FLOW_HOME/platforms/asap7/lib/NLDM/fakeregfile_*.lib
      read_verilog $netlist
      hierarchy -check -top $unit
      setattr -mod -unset keep_hierarchy
      flatten -noscopeinfo
      hierarchy -top $unit
      opt_clean -purge
      select -assert-none t:* t:\$_* %d t:fakeregfile_* %d
      rename $unit $variant
      write_verilog -noattr $dir/gates.v") > /dev/null 2>&1; then
    fail "cell flattening FAIL, see $dir/flatten.log"
    return
  fi

  # Bench ports from the netlist header. Inputs idle at zero, and active-low
  # ones at one.
  awk -v variant="$variant" -v data=",$data," -v valid=",$valid," '
    function check_bit(name, bit) {
      return "    if ($isunknown(" name bit ")) begin\n      unknown++;\n" \
             "      $display(\"xcheck: unknown output " name bit " at %0t\", $time);\n    end\n"
    }
    $1 == "input" || $1 == "output" {
      name = $NF; sub(";", "", name); width = (NF == 3) ? $2 : ""
      bits = width; gsub(/[\[\]]/, "", bits); split(bits, range, ":"); bits = width == "" ? 1 : range[1] + 1
      structs = 0
      if (index(valid, "," name ",")) structs = 1
      else if (match(valid, "," name "\\*[0-9]+,")) structs = substr(valid, RSTART + length(name) + 2, RLENGTH - length(name) - 3)
      if (name == "clk_i" || name == "rst_ni") next
      if ($1 == "input") {
        idle = (name ~ /_n(_i)?$|_ni$/) ? "'\''1" : "'\''0"
        decl = decl "  logic " width " " name " = " idle ";\n"
      } else {
        decl = decl "  wire " width " " name ";\n"
        if (structs > 0) {
          for (i = 1; i <= structs; i++) check = check check_bit(name, "[" i * bits / structs - 1 "]")
        } else if (!index(data, "," name ",")) {
          check = check check_bit(name, "")
        }
      }
      conn = conn ",\n      ." name "(" name ")"
    }
    END {
      printf "%s\n  %s u_dut (\n      .clk_i(clk),\n      .rst_ni(rst_n)%s\n  );\n\n", decl, variant, conn
      printf "  task automatic check_outputs(inout int unsigned unknown);\n%s  endtask\n", check
    }' "$dir/gates.v" > "$dir/dut.svh"

  for word in ${data//,/ } ${valid//,/ }; do
    grep -q "^ *output .*\b${word%\**};" "$dir/gates.v" || { fail "no output ${word%\**}"; return; }
  done

  if ! (ulimit -v $((memory * 1024 * 1024))
    measure "$variant xcheck_build" iverilog -g2012 -o "$dir/xcheck.vvp" -s tb_unit_x \
      -I "$dir" syn/models/fakeregfile_*.sv "$dir/gates.v" dv/netlist/tb_unit_x.sv) \
    > "$dir/xcheck_build.log" 2>&1; then
    fail "Icarus build FAIL, see $dir/xcheck_build.log"
    return
  fi
  (ulimit -v $((memory * 1024 * 1024))
    measure "$variant xcheck_run" timeout "$limit" vvp -n "$dir/xcheck.vvp") > "$dir/xcheck.log" 2>&1
  grep -qx "xcheck: pass" "$dir/xcheck.log" || { fail "xcheck FAIL, see $dir/xcheck.log"; return; }
  echo "pass" > "$dir/status"
}
export -f check_variant

echo "$variants" | xargs -P "${NETLIST_JOBS:-2}" -L 1 bash -c 'check_variant "$@"' _

# =============================================================================
# Smoke test with the netlists in place, one top-level build per group
# =============================================================================

# NETLIST_SMOKE=0 leaves the builds out, and the target then fails
status=0
[ "${NETLIST_SMOKE:-1}" = 0 ] && groups="" || groups=$(echo "$variants" | awk '!seen[$3]++ { print $3 }')
for group in $groups; do
  members=$(echo "$variants" | awk -v group="$group" '$3 == group')
  sizes=$(echo "$members" | awk '{ print $4 }' | sort -u)
  dir=$out/smoke/$group
  rm -rf "$dir"
  mkdir -p "$dir"
  if [ "$(echo "$sizes" | wc -l)" -ne 1 ]; then
    echo "netlist: build $group mixes testbench sizes"
    status=1
    continue
  fi

  # A unit keeps its RTL ports and parameters in a wrapper that picks the
  # netlist of its parameter set and stops elaboration on any other set
  replaced=()
  : > "$dir/netlists.f"
  for unit in $(echo "$members" | awk '{ print $2 }' | sort -u); do
    file=$(grep -l "^module $unit\b" rtl/*.sv)
    replaced+=("$file")
    {
      sed -n "/^module $unit\b/,/^ *);/p" "$file"
      echo "$members" | awk -v unit="$unit" '
        $2 == unit {
          cond = ""
          count = 0
          for (i = 5; i <= NF; i++) if ($i !~ /=/) word[++count] = $i
          for (i = 1; i < count; i += 2) cond = cond (cond == "" ? "" : " && ") "(" word[i] " == " word[i + 1] ")"
          if (cond == "") cond = "1"
          printf "  %sif (%s) begin : g_%s\n    %s u_netlist (.*);\n  end\n", \
            (n++ ? "else " : ""), cond, $1, $1
        }
        END { printf "  else begin : g_unmatched\n    $fatal(1, \"%s: no netlist for these parameters\");\n  end\n", unit }'
      echo "endmodule"
    } > "$dir/$unit.sv"
    echo "$dir/$unit.sv" >> "$dir/netlists.f"
    for variant in $(echo "$members" | awk -v unit="$unit" '$2 == unit { print $1 }'); do
      echo "$out/units/$variant/gates.v" >> "$dir/netlists.f"
    done
  done
  grep -vxF -f <(printf '%s\n' "${replaced[@]}") rtl/opd_top.f > "$dir/rtl.f"
  ls syn/models/fakeregfile_*.sv >> "$dir/rtl.f"
  cat "$dir/netlists.f" >> "$dir/rtl.f"

  # A build is run only when every one of its variants has a netlist
  for variant in $(echo "$members" | awk '{ print $1 }'); do
    test -f "$out/units/$variant/gates.v" || echo "no netlist for $variant" >> "$dir/result"
  done
  if [ -s "$dir/result" ]; then
    echo "netlist: smoke of $group not run, $(paste -sd, "$dir/result")"
    status=1
    continue
  fi

  printf 'smoke 1\n' > "$dir/tests.list"
  export RTL_LIST=$dir/rtl.f TEST_TIMEOUT=$limit TB_SIZES=$sizes
  if TEST_LIST=/dev/null measure "$group tb_build" "${launch[@]}" dv/run_tests.sh "$dir/tb" \
    > "$dir/test.log" 2>&1; then
    REUSE_BUILD=1 TEST_LIST=$dir/tests.list measure "$group tb_run" dv/run_tests.sh "$dir/tb" \
      >> "$dir/test.log" 2>&1
  fi
  if grep -qx "1 passed, 0 failed" "$dir/test.log"; then
    echo "pass" > "$dir/result"
  else
    echo "FAIL, see $dir/test.log" > "$dir/result"
  fi
done

# =============================================================================
# Summary
# =============================================================================

while read -r variant unit group sizes params; do
  cells=$(cat "$out/units/$variant/cells" 2> /dev/null)
  unit_status=$(cat "$out/units/$variant/status" 2> /dev/null || echo "no result")
  smoke=$(cat "$out/smoke/$group/result" 2> /dev/null || echo "no result")
  [ "$unit_status" = pass ] && [ "$smoke" = pass ] || status=1
  printf 'netlist: %-22s %-8s %-6s %8s cells  xcheck %s  smoke %s\n' \
    "$variant" "$group" "$sizes" "${cells:-?}" "$unit_status" "$smoke"
done <<< "$variants"
sed 's/^/netlist: /' "$out/resources.txt"
echo "netlist: $([ $status -eq 0 ] && echo pass || echo FAIL)"
exit $status
