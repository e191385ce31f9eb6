#!/usr/bin/env bash
# Runs every SymbiYosys job in this folder into $BUILD/formal/ and fails
# unless every task of every job ends PASS (FAIL, UNKNOWN, TIMEOUT or ERROR
# fail). Tasks run one after another: each holds a base case and an
# induction process, so the run stays on two cores.
set -u
here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../.." && pwd)"
build="${BUILD:-build}"
case "$build" in /*) ;; *) build="$root/$build" ;; esac
out="$build/formal"
mkdir -p "$out"
cd "$here" || exit 1

failed=0
passed=0
for job in *.sby; do
  unit="${job%.sby}"
  tasks="$(sby --dumptasks "$job")"
  if [ -z "$tasks" ]; then
    sby -f -d "$out/$unit" "$job" >"$out/$unit.log" 2>&1
    dirs=("$out/$unit")
  else
    sby -f --sequential --prefix "$out/$unit" "$job" >"$out/$unit.log" 2>&1
    dirs=()
    for task in $tasks; do dirs+=("$out/${unit}_$task"); done
  fi
  for dir in "${dirs[@]}"; do
    verdict="$(head -n 1 "$dir/status" 2>/dev/null | cut -d' ' -f1)"
    echo "${verdict:-NO-STATUS} $(basename "$dir")"
    if [ "$verdict" = "PASS" ]; then
      passed=$((passed + 1))
    else
      failed=$((failed + 1))
    fi
  done
done

echo "formal: $passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
