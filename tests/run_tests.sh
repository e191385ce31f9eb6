#!/usr/bin/env bash
# Builds and runs, for each block of $BLOCKS, the benches of tests/cases/<block>/
# in parallel, then its X-start bench in Icarus, and prints one "N passed,
# N failed" line. A failing run named in the README's known-issues list is
# reported as known and does not fail the suite; any other failure, crash,
# time-out or missing list does.
set -uo pipefail
export BUILD=${BUILD:-build} VERILATOR=${VERILATOR:-verilator}
JOBS=${JOBS:-$(nproc)}
# Each entry "<block>:<prefix>"; the prefix names the small-set define <PREFIX>_SMALL.
BLOCKS=${BLOCKS:-ddr_cmd_monitor:dcm}
export VL_FLAGS
# Random initial state in every build, assertions on, user coverage collected;
# VL_EXTRA adds flags (make coverage adds line and branch coverage).
# shellcheck source=tests/sim_flags.sh
source tests/sim_flags.sh
VL_FLAGS="$VL_BASE_FLAGS --coverage-user -Irtl ${VL_EXTRA:-}"
mkdir -p "$BUILD/logs"

# The checkers of a list of RTL files: sva/<unit>_checker.sv of each unit that has one.
checkers_of() {
  local f
  for f in "$@"; do f=${f#rtl/}; [ -f "sva/${f%.v}_checker.sv" ] && echo "sva/${f%.v}_checker.sv"; done | tr '\n' ' '
}
# One build per bench and parameter variant: "<block> <dir> <top> <extra flags...>".
# A block's checkers are those of the units in its file list; a system bench
# names every block's file list in its own bench.f and takes all their checkers.
build_one() {
  local block=$1 dir=$2 top=$3 lists rtl sva srcs
  shift 3
  if [ "${top%_system}" != "$top" ]; then
    lists=$(sed -n 's|^-f \(rtl/.*\.f\)$|\1|p' "tests/$block/system/bench.f")
  else
    lists=rtl/$block.f
  fi
  # shellcheck disable=SC2086
  rtl=$(grep -h '\.v$' $lists | awk '!seen[$0]++' | tr '\n' ' ')
  # shellcheck disable=SC2086
  sva=$(checkers_of $rtl)
  if [ "${top%_system}" != "$top" ]; then
    srcs="-Itests/$block/top $sva -f tests/$block/system/bench.f"
  elif [ "$top" = "tb_$block" ]; then
    srcs="-Itests/$block/top -f rtl/$block.f $sva -f tests/$block/top/bench.f"
  else
    srcs="$rtl $sva tests/$block/unit/$top.sv"
  fi
  mkdir -p "$BUILD/$dir"
  # shellcheck disable=SC2086
  if $VERILATOR $VL_FLAGS -Mdir "$BUILD/$dir" --top-module "$top" "$@" $srcs \
    >"$BUILD/logs/build-${dir//\//-}.log" 2>&1; then
    # Only the executable is needed; precompiled headers alone take ~190 MB a build.
    rm -f "$BUILD/$dir"/*.gch "$BUILD/$dir"/*.o "$BUILD/$dir"/*.a
    echo "built $dir"
  else
    echo "BUILD FAILED $dir (see $BUILD/logs/build-${dir//\//-}.log)"
    rm -f "$BUILD/$dir/V$top"
  fi
}
# A run passes only when it exited 0 and printed TEST PASSED and no TEST FAILED.
verdict() {
  if grep -q '^exit=0$' "$2" && grep -q '^TEST PASSED' "$2" && ! grep -q 'TEST FAILED' "$2"; then
    echo "PASS $1"
  else
    echo "FAIL $1"
  fi
}
# One run: "<name> <dir> <top> <seed> <plusargs...>"; a run has 300 s.
run_one() {
  local name=$1 dir=$2 top=$3 seed=$4
  shift 4
  local log="$BUILD/logs/run-${name//[:\/]/_}.log"
  if [ ! -x "$BUILD/$dir/V$top" ]; then
    echo "no executable (build failed)" >"$log"
  else
    # Each run writes its own coverage data file; parallel runs share a folder.
    mkdir -p "$BUILD/coverage"
    local cov
    cov="$(cd "$BUILD" && pwd)/coverage/${name//[:\/]/_}.dat"
    (cd "$BUILD/$dir" && timeout 300 "./V$top" +verilator+rand+reset+2 "+verilator+seed+$seed" \
      "+verilator+coverage+file+$cov" "+seed=$seed" "$@") >"$log" 2>&1
    echo "exit=$?" >>"$log"
  fi
  verdict "$name" "$log"
}
# One four-state run: "<block> <prefix>": the block's X-start bench on its RTL in
# Icarus, every register starting unknown (Verilator is two-state and cannot show an X).
xstart_one() {
  local block=$1 prefix=$2 name=$1:xstart:rtl dir=$BUILD/$1/xstart
  local bench=tests/$block/xstart/tb_${prefix}_xstart.v log="$BUILD/logs/run-$1_xstart_rtl.log"
  mkdir -p "$dir"
  if [ ! -s "$bench" ]; then
    echo "no bench $bench" >"$log"
  elif iverilog -g2005 -o "$dir/sim" -s "tb_${prefix}_xstart" -c "rtl/$block.f" "$bench" >"$log" 2>&1; then
    timeout 300 vvp -n "$dir/sim" >>"$log" 2>&1
    echo "exit=$?" >>"$log"
  fi
  verdict "$name" "$log"
}
export -f checkers_of build_one verdict run_one xstart_one

# Run names: "<block>:<bench>[_<overrides>]:<seed>", "<block>:top:<test>:<set>:<seed>",
# "<block>:system:<case>:<set>:<seed>" and "<block>:xstart:rtl".
builds=() runs=() missing=0
for entry in $BLOCKS; do
  block=${entry%%:*} prefix=${entry#*:}
  cases=tests/cases/$block
  for list in "$cases/unit_tests.txt" "$cases/top_tests.txt" "rtl/$block.f"; do
    [ -s "$list" ] || { echo "MISSING $list"; missing=1; }
  done
  [ -s "$cases/unit_tests.txt" ] && while read -r bench seed rest; do
    [ -z "${bench:-}" ] || [ "${bench:0:1}" = "#" ] && continue
    suffix=$(echo "$rest" | tr -c 'A-Za-z0-9\n' '_' | tr -d '\n')
    dir="$block/unit/$bench${suffix:+_$suffix}"
    builds+=("$block $dir $bench${rest:+ $rest}")
    runs+=("$block:${bench}${suffix:+_$suffix}:$seed $dir $bench $seed")
  done <"$cases/unit_tests.txt"
  [ -s "$cases/top_tests.txt" ] && while read -r test seed set; do
    [ -z "${test:-}" ] || [ "${test:0:1}" = "#" ] && continue
    if [ "$set" = small ]; then flag=+define+${prefix^^}_SMALL; else flag=; fi
    builds+=("$block $block/top-$set tb_$block${flag:+ $flag}")
    runs+=("$block:top:$test:$set:$seed $block/top-$set tb_$block $seed +test=$test")
  done <"$cases/top_tests.txt"
  # Optional: a system bench with another block, tests/<block>/system/.
  [ -f "$cases/system_tests.txt" ] && while read -r sys_case seed set; do
    [ -z "${sys_case:-}" ] || [ "${sys_case:0:1}" = "#" ] && continue
    if [ "$set" = small ]; then flag=+define+${prefix^^}_SMALL; else flag=; fi
    builds+=("$block $block/system-$set tb_${prefix}_system${flag:+ $flag}")
    runs+=("$block:system:$sys_case:$set:$seed $block/system-$set tb_${prefix}_system $seed +case=$sys_case")
  done <"$cases/system_tests.txt"
done

# No line may end in a blank: xargs -L would join it with the next one.
printf '%s\n' "${builds[@]}" | sort -u | xargs -P "$((JOBS / 2 > 0 ? JOBS / 2 : 1))" -L 1 bash -c 'build_one "$@"' _
results=$({
  printf '%s\n' "${runs[@]}" | xargs -P "$JOBS" -L 1 bash -c 'run_one "$@"' _
  for entry in $BLOCKS; do xstart_one "${entry%%:*}" "${entry#*:}"; done
} | sort)
echo "$results"

known=$(sed -n '/^## Known issues/,/^## [^K]/p' README.md | grep -oP '^- `\K[^`]+' || true)
passed=0 failed=0 known_failed=0
while read -r verdict name; do
  [ -z "$verdict" ] && continue
  if [ "$verdict" = PASS ]; then
    passed=$((passed + 1))
  elif grep -qxF "$name" <<<"$known"; then
    known_failed=$((known_failed + 1))
    echo "known issue, still failing: $name"
  else
    failed=$((failed + 1))
  fi
done <<<"$results"
echo "$passed passed, $failed failed ($known_failed known failures listed in README.md)"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ] && [ "$missing" -eq 0 ]
