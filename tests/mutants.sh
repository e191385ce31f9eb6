#!/usr/bin/env bash
# Plants each fault of tests/cases/ddr_cmd_monitor/mutants.tsv in its own copy of rtl/ under
# $BUILD/mutants/<id>/, builds the one run named for it against that copy and
# runs it. Killed means the run failed by its own checks, its assertions or its
# cycle watchdog; a build error, a crash or a time-out is an error, not a kill.
set -uo pipefail
export BUILD=${BUILD:-build} VERILATOR=${VERILATOR:-verilator}
JOBS=${JOBS:-$(nproc)}
CASES=tests/cases/ddr_cmd_monitor BENCH=tests/ddr_cmd_monitor
TABLE=${MUTANTS_TABLE:-$CASES/mutants.tsv}
OUT=$(realpath -m "$BUILD/mutants")
export OUT VL_FLAGS CASES BENCH
# The shared simulation flags, without coverage collection; each mutant adds its own RTL copy.
# shellcheck source=tests/sim_flags.sh
source tests/sim_flags.sh
VL_FLAGS="$VL_BASE_FLAGS"

# build_and_run <dir> <rtl copy> <test words>: prints PASS, FAIL or ERROR <why>.
build_and_run() {
  local dir=$1 root=$2 top seed params="" plus="" srcs
  read -r -a words <<<"$3"
  mkdir -p "$dir"
  sed -e "s|^+incdir+rtl|+incdir+$root|" -e "s|^rtl/|$root/|" rtl/ddr_cmd_monitor.f >"$dir/rtl.f"
  if [ "${words[0]}" = top ]; then
    top=tb_ddr_cmd_monitor seed=${words[2]} plus="+test=${words[1]}"
    [ "${words[3]}" = small ] && params=+define+DCM_SMALL
    srcs="-I$BENCH/top -f $dir/rtl.f sva/dcm_*_checker.sv -f $BENCH/top/bench.f"
  else
    top=${words[0]} seed=${words[1]} params="${words[*]:2}"
    srcs="$(grep '\.v$' "$dir/rtl.f" | tr '\n' ' ') sva/dcm_*_checker.sv $BENCH/unit/$top.sv"
  fi
  # shellcheck disable=SC2086
  if ! $VERILATOR $VL_FLAGS -I"$root" -Mdir "$dir/obj" --top-module "$top" $params $srcs \
    >"$dir/build.log" 2>&1; then
    echo "ERROR build failed ($dir/build.log)"
    return
  fi
  # Only the executable is needed; precompiled headers alone take ~190 MB a build.
  rm -f "$dir/obj"/*.gch "$dir/obj"/*.o "$dir/obj"/*.a
  (cd "$dir/obj" && timeout 300 "./V$top" +verilator+rand+reset+2 "+verilator+seed+$seed" \
    "+seed=$seed" $plus) >"$dir/run.log" 2>&1
  local rc=$?
  if [ "$rc" -eq 124 ]; then
    echo "ERROR wall-clock time-out ($dir/run.log)"
  elif [ "$rc" -eq 0 ] && grep -q '^TEST PASSED' "$dir/run.log" && ! grep -q 'TEST FAILED' "$dir/run.log"; then
    echo PASS
  elif [ "$rc" -ne 0 ] && grep -qE 'TEST FAILED|Assertion failed|%Error: .*(sva|tests)/' "$dir/run.log"; then
    echo FAIL
  else
    echo "ERROR exit $rc without a failed check ($dir/run.log)"
  fi
}

# One baseline per named run, on the unmodified RTL.
baseline() {
  echo "$(build_and_run "$OUT/baseline/${1// /_}" "$PWD/rtl" "$1") $1"
}

# mutant <id> <file> <line> <old> <new> <test>: the copy, the one substitution, the run.
mutant() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6 dir=$OUT/$1
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r rtl "$dir/rtl"
  # Literal text, found exactly once on that line, or the row is wrong.
  if ! awk -v at="$line" -v old="$old" -v new="$new" '
      NR == at { rest = $0; out = ""; hits = 0
                 while ((pos = index(rest, old)) > 0) {
                   hits++; out = out substr(rest, 1, pos - 1) new; rest = substr(rest, pos + length(old)) }
                 if (hits != 1) { exit 3 }
                 $0 = out rest }
      { print }' "$file" >"$dir/mutated.v"; then
    echo "ERROR $id: old text not found exactly once on $file:$line"
    return
  fi
  mv "$dir/mutated.v" "$dir/$file"
  local verdict
  verdict=$(build_and_run "$dir/run" "$dir/rtl" "$test")
  case $verdict in
    FAIL) echo "KILLED $id ($test)" ;;
    PASS) echo "SURVIVED $id ($test)" ;;
    *) echo "ERROR $id: ${verdict#ERROR }" ;;
  esac
}
export -f build_and_run baseline mutant

rows=$(grep -v '^#' "$TABLE" | grep -v '^[[:space:]]*$')
bad=0 waived=0 to_run=()
while IFS=$'\t' read -r id file line old new test verdict; do
  if [ -z "$verdict" ]; then
    echo "row $id: missing columns"
    bad=1
    continue
  fi
  # The named run must be one of the run lists.
  read -r -a words <<<"$test"
  if [ "${words[0]}" = top ]; then
    grep -qx "${words[1]} ${words[2]} ${words[3]}" $CASES/top_tests.txt || { echo "row $id: no run '$test'"; bad=1; }
  else
    grep -qx "$test" $CASES/unit_tests.txt || { echo "row $id: no run '$test'"; bad=1; }
  fi
  case $verdict in
    killed) to_run+=("$id") ;;
    waived*) waived=$((waived + 1)) ;;
    equivalent*) ;;
    *) echo "row $id: unknown verdict '$verdict'"; bad=1 ;;
  esac
done <<<"$rows"
[ "$waived" -le 2 ] || { echo "$waived waivers, at most 2 allowed"; bad=1; }

mkdir -p "$OUT"
parallel=$((JOBS / 2 > 0 ? JOBS / 2 : 1))
base=$(cut -f6 <<<"$rows" | sort -u | tr '\n' '\0' | xargs -0 -P "$parallel" -I{} bash -c 'baseline "$1"' _ {})
echo "$base" | sed 's/^/baseline: /'
if grep -qv '^PASS ' <<<"$base"; then
  echo "a baseline run does not pass on the unmodified RTL: no mutant verdict is valid"
  exit 1
fi

results=$(awk -F'\t' -v OFS='\t' '$7 == "killed" { print $1, $2, $3, $4, $5, $6 }' <<<"$rows" |
  tr '\t\n' '\0\0' |
  xargs -0 -n 6 -P "$parallel" bash -c 'mutant "$@"' _ | sort)
echo "$results"
killed=$(grep -c '^KILLED' <<<"$results")
survived=$(grep -c '^SURVIVED' <<<"$results")
errors=$(grep -c '^ERROR' <<<"$results")
echo "$killed killed, $survived survived, $errors errors of ${#to_run[@]} run; $waived waived"
[ "$bad" -eq 0 ] && [ "$killed" -eq "${#to_run[@]}" ] && [ "${#to_run[@]}" -gt 0 ]
