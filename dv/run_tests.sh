#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : build the top-level testbench and run the test list
# =============================================================================

set -u

root="$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)"
build="${1:-${BUILD_DIR:-build/tb}}"
list="${TEST_LIST:-dv/tests/cases/top.list}"
jobs="${JOBS:-2}"
limit="${TEST_TIMEOUT:-3600}"
cflags="${TB_OPT:--O2}"
coverage="${COVERAGE:-0}"
sizes="${TB_SIZES:-full}"

cd "$root"
mkdir -p "$build/logs"
build="$(cd "$build" && pwd)"

# -----------------------------------------------------------------------------
# Build
# -----------------------------------------------------------------------------

if [ -n "${RTL_LIST:-}" ]; then
  rtl_args=(-f "$RTL_LIST")
elif [ -f rtl/opd_top.f ]; then
  rtl_args=(-f rtl/opd_top.f)
else
  rtl_args=(rtl/opd_pkg.sv rtl/opd_ecc_pkg.sv)
  for file in rtl/*.sv; do
    case "$file" in
      rtl/opd_pkg.sv | rtl/opd_ecc_pkg.sv) ;;
      *) rtl_args+=("$file") ;;
    esac
  done
fi

tb_files=(
  dv/models/tb_dram_pkg.sv
  dv/models/tb_dfi_phy.sv
  dv/tb/tb_axi_if.sv
  dv/tb/tb_apb_if.sv
  dv/tb/tb_pkg.sv
  dv/tb/tb_dfi_monitor.sv
  dv/tb/tb_top.sv
)

if [ ! -r "$list" ]; then
  echo "FAIL no test list $list"
  echo "0 passed, 1 failed"
  exit 1
fi
mapfile -t tests < <(grep -v '^\s*#' "$list" | grep -v '^\s*$')

# Line and branch coverage, one data file per test
build_args=()
if [ "$coverage" = "1" ]; then
  build_args=(--coverage-line)
  mkdir -p "$build/cov"
fi

# TB_DEFINES adds testbench defines, such as OPD_TB_NETLIST for unit netlists
for define in ${TB_DEFINES:-}; do
  build_args+=("+define+$define")
done

# TB_SIZES=small builds the controller with reduced queues and buffers
case "$sizes" in
  full) ;;
  small) build_args+=(+define+OPD_TB_SIZES_SMALL) ;;
  *)
    echo "FAIL build, unknown TB_SIZES $sizes"
    echo "0 passed, ${#tests[@]} failed"
    exit 1
    ;;
esac

# Object cache for repeated builds of nearly the same design
# Verilator concatenates its C++ into one unit per build job by default, so a
# one-line change would recompile a whole unit. Grouping is turned off to keep
# each split file in the cache on its own.
make_cache=""
if command -v ccache > /dev/null 2>&1; then
  make_cache="OBJCACHE=ccache"
  build_args+=(--output-groups 0)
  export CCACHE_DIR="${CCACHE_DIR:-$root/build/ccache}"
  export CCACHE_NOHASHDIR=1
  # Direct mode also for the files compiled right after the precompiled header
  export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
fi

# IMPURE is expected, because the out-of-line test tasks use the signals of
# the testbench top
verilator_args=(
  --timing --assert
  -x-assign unique -x-initial unique
  --threads 1 -j "$jobs" --timescale 1ps/1ps --unroll-count 8
  "${build_args[@]}"
  -Wno-fatal -Wno-lint -Wno-style -Wno-IMPURE -Werror-USERFATAL
  -Idv/tb -Idv/models
  --top-module tb_top -o tb_top
  "${rtl_args[@]}" "${tb_files[@]}"
)

# Each test task is kept out of line (no_inline_task), because inlined into
# the dispatch they formed one coroutine of over 500,000 lines. A generated
# file above 8 MB still stays at -O0, since GCC would optimize it for far
# longer than the tests run, and the rest take TB_OPT. Objects at -O0 read
# the plain header, because GCC rejects a precompiled header made at another
# level. Make expands $@ for each object.
make_args=(OPT_SLOW=-O0 "OPT_GLOBAL=$cflags" $make_cache)
compile_model() {
  local plain="${2:-} $(find "$1" -maxdepth 1 -name '*.cpp' -size +8M -printf '%f ' | sed 's/\.cpp/.o/g')"
  local fast="${3:-$cflags}"
  echo "$cflags" > "$1/tb_opt"
  make -C "$1" -f Vtb_top.mk -j "$jobs" "${make_args[@]}" \
    "OPT_FAST=\$(if \$(filter $plain,\$@),-O0,$fast)" \
    "VK_PCH_I_FAST=-include Vtb_top__pch.h\$(if \$(filter $plain,\$@),,.fast)"
}

# A build from BASE_OBJ starts from the objects of an unchanged design and
# takes over only the generated files that differ, so make recompiles just
# those and what includes them. GCC does not always write the same
# precompiled header for the same input, and a new one makes every object
# that includes it miss the cache, so the base header is kept unless its
# sources change. A base built with other options is not used.
# The files that differ are compiled at -O0, because a mutant runs one short
# test. A changed header recompiles every object, and then all of them and
# the precompiled header are built at -O0.
build_flags() {
  sed '/^VM_USER_DIR/,/^$/d' "$1/Vtb_top.mk"
  grep '^VM_[A-Z_]* = [0-9]' "$1/Vtb_top_classes.mk"
  cat "$1/tb_opt" 2> /dev/null || echo "$cflags"
}

build_model() {
  local changed="" fast=""
  if [ -z "${BASE_OBJ:-}" ]; then
    verilator --main --exe "${verilator_args[@]}" -Mdir "$build/obj" || return 1
    compile_model "$build/obj"
    return
  fi
  rm -rf "$build/obj" "$build/stage"
  verilator --main --exe "${verilator_args[@]}" -Mdir "$build/stage" || return 1
  if [ -x "$BASE_OBJ/tb_top" ] && cmp -s <(build_flags "$BASE_OBJ") <(build_flags "$build/stage"); then
    cp -a "$BASE_OBJ" "$build/obj" || return 1
    # The base makefile differs only in the source folder, and a new one would
    # rebuild the runtime objects
    rm "$build/stage/Vtb_top.mk"
    for file in "$build/stage"/*; do
      file="${file##*/}"
      cmp -s "$build/stage/$file" "$build/obj/$file" && continue
      cp "$build/stage/$file" "$build/obj/"
      case "$file" in
        *.h) fast=-O0 ;;
        *.cpp) changed+="${file%.cpp}.o " ;;
      esac
    done
    rm -rf "$build/stage"
    if [ -n "$fast" ]; then
      rm -f "$build/obj/Vtb_top__pch.h.fast.gch"
      changed=""
    fi
  else
    echo "base $BASE_OBJ not usable, full build"
    mv "$build/stage" "$build/obj"
  fi
  compile_model "$build/obj" "$changed" "$fast"
}

# REUSE_BUILD runs the tests on the binary already in the build folder
echo "build: $build"
if [ -n "${REUSE_BUILD:-}" ]; then
  test -x "$build/obj/tb_top" || {
    echo "FAIL build, no binary in $build/obj"
    echo "0 passed, ${#tests[@]} failed"
    exit 1
  }
elif ! build_model > "$build/logs/build.log" 2>&1; then
  grep -m 20 '%Error' "$build/logs/build.log"
  echo "FAIL build, see $build/logs/build.log"
  echo "0 passed, ${#tests[@]} failed"
  exit 1
else
  echo "build: $SECONDS s"
fi

# -----------------------------------------------------------------------------
# Run
# -----------------------------------------------------------------------------

run_one() {
  local name="$1" seed="$2"
  shift 2
  local log="$build/logs/${name}_${seed}.log"
  local cov_file=()
  if [ "$coverage" = "1" ]; then
    cov_file=(+verilator+coverage+file+"$build/cov/${name}_${seed}.dat")
  fi
  local start=$SECONDS

  # The limit is on CPU time, so a loaded machine does not fail a test that is
  # only slow. The wall-clock limit, ten times longer, catches a stalled run.
  (
    ulimit -t "$limit"
    exec timeout "$((limit * 10))" "$build/obj/tb_top" +TEST="$name" +SEED="$seed" \
      +verilator+seed+"$seed" +verilator+rand+reset+2 "${cov_file[@]}" "$@"
  ) > "$log" 2>&1
  local rc=$?
  echo "$rc" > "$log.rc"
  echo $((SECONDS - start)) > "$log.sec"

  # The one pass rule, which the mutant flow also reads. A simulator error
  # fails the run even after its PASS line, because a list line may raise the
  # error limit, which lets a run go on past a failed assertion with exit 0.
  if [ "$rc" = 0 ] && grep -q "^TEST $name PASS$" "$log" && ! grep -q -E '%(Error|Fatal)' "$log"; then
    echo PASS > "$log.verdict"
  else
    echo FAIL > "$log.verdict"
  fi
}

# The longest tests start first, by the run times in the seconds table. The
# table lists only the long tests, and the others follow in list order.
seconds_table="${TEST_SECONDS:-dv/tests/cases/test_seconds.tsv}"
declare -A recorded=()
if [ -f "$seconds_table" ]; then
  while read -r name seed secs; do
    recorded["$name $seed"]="$secs"
  done < <(grep -v '^\s*#' "$seconds_table")
fi
order=()
while read -r _ index; do
  order+=("$index")
done < <(for index in "${!tests[@]}"; do
  read -r -a fields <<< "${tests[$index]}"
  echo "${recorded["${fields[0]} ${fields[1]}"]:-0} $index"
done | sort -k1,1nr -k2,2n)

running=0
for index in "${order[@]}"; do
  read -r -a fields <<< "${tests[$index]}"
  run_one "${fields[@]}" &
  running=$((running + 1))
  if [ "$running" -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
done
wait

# Failing tests listed as known issues are reported but do not fail the run
known_list="${KNOWN_LIST:-dv/tests/cases/known_issues.list}"
is_known() {
  [ -f "$known_list" ] && grep -v '^\s*#' "$known_list" | grep -qx "$1 $2"
}

passed=0
failed=0
known=0
for line in "${tests[@]}"; do
  read -r -a fields <<< "$line"
  name="${fields[0]}"
  seed="${fields[1]}"
  log="$build/logs/${name}_${seed}.log"
  rc="$(cat "$log.rc" 2>/dev/null || echo 1)"
  if [ "$(cat "$log.verdict" 2>/dev/null)" = PASS ]; then
    echo "PASS $name $seed"
    passed=$((passed + 1))
  else
    if [ "$rc" = "124" ]; then
      reason="timeout after $((limit * 10)) s"
    elif [ "$rc" = "152" ] || [ "$rc" = "137" ]; then
      reason="CPU limit of ${limit} s"
    elif grep -q "^TEST $name FAIL$" "$log"; then
      reason="$(grep -m 1 '^ERROR' "$log")"
    elif grep -q "^TEST $name PASS$" "$log"; then
      reason="$(grep -c -E '%(Error|Fatal)' "$log") simulator errors: $(grep -m 1 -E '%(Error|Fatal)' "$log")"
    else
      reason="no result line, exit $rc: $(grep -m 1 -E '%Error|%Fatal|ERROR' "$log")"
    fi
    if is_known "$name" "$seed"; then
      echo "KNOWN $name $seed: $reason"
      known=$((known + 1))
    else
      echo "FAIL $name $seed: $reason"
      failed=$((failed + 1))
    fi
  fi
  grep '^MEASURE' "$log" | sed 's/^/    /'
done

echo "$known known failures, listed in the README"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
