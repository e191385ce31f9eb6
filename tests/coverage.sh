#!/usr/bin/env bash
# Line, branch and cover-point coverage: runs the make test lists with
# Verilator line coverage added, merges the data and checks the RTL against
# 90 % of lines and of branches, with every cover point of the benches hit.
set -uo pipefail
BUILD=${BUILD:-build}
LINE_TARGET=90
BRANCH_TARGET=90
COV_BUILD=$BUILD/linecov
OUT=$COV_BUILD/report
EXCLUSIONS=tests/cases/ddr_cmd_monitor/coverage_exclusions.txt
rm -rf "$COV_BUILD/coverage" "$OUT"
mkdir -p "$OUT"

# The same suite as make test, in its own build folder, with line and branch points.
BUILD=$COV_BUILD VL_EXTRA=--coverage-line bash tests/run_tests.sh >"$OUT/tests.log"
tests_rc=$?
tail -n 1 "$OUT/tests.log"
if [ "$tests_rc" -ne 0 ]; then
  grep -E '^(FAIL|BUILD FAILED)' "$OUT/tests.log"
  echo "FAIL: the test suite did not pass (see $OUT/tests.log)"
fi

[ -f "$EXCLUSIONS" ] || { echo "FAIL: $EXCLUSIONS is missing"; exit 1; }
shopt -s nullglob
dats=("$COV_BUILD"/coverage/*.dat)
[ "${#dats[@]}" -gt 0 ] || { echo "FAIL: no coverage data in $COV_BUILD/coverage"; exit 1; }
verilator_coverage --write "$OUT/merged.dat" "${dats[@]}" || { echo "FAIL: merge"; exit 1; }

# Points are summed over instances and parameter sets: a point counts as hit
# when any run reached it anywhere. An exclusion is "<rtl file>:<line> <point>
# <reason>", the point being the Verilator point name on that line (block, if,
# else, cond_then, case...); one that matches nothing, or whose point was hit
# (then it was reachable after all), fails.
summary=$(awk -v excl="$EXCLUSIONS" -f /dev/stdin "$OUT/merged.dat" <<'AWK'
BEGIN {
  while ((getline row <excl) > 0) {
    if (row ~ /^[ \t]*(#|$)/) continue
    split(row, word, " ")
    if (word[3] == "") print "FAIL: exclusion without a reason: " row
    want[word[1] " " word[2]] = row
  }
}
/^C / {
  key = $0; sub(/^C '/, "", key); sub(/' [0-9]+$/, "", key)
  n = split(key, field, "\001"); delete attr
  for (i = 2; i <= n; i++) { split(field[i], kv, "\002"); attr[kv[1]] = kv[2] }
  kind = attr["page"]; sub(/\/.*/, "", kind)
  if (kind ~ /^v_(line|branch)$/) {
    if (attr["f"] !~ /^rtl\//) next
    spot = attr["f"] ":" attr["l"] " " attr["o"]
    if (spot in want) {
      if ($NF + 0 > 0) hit_excl[spot] = 1; else used[spot] = 1
      next
    }
  }
  name = (kind ~ /^v_(user|covergroup)$/) ? "cover" : substr(kind, 3)
  total[name " " attr["f"] ":" attr["l"] " col " attr["n"] " " attr["o"] attr["bin"]] += $NF
}
END {
  for (spot in want) {
    if (spot in hit_excl) print "FAIL: excluded point was hit: " want[spot]
    else if (!(spot in used)) print "FAIL: exclusion matches no point: " want[spot]
  }
  for (id in total) {
    split(id, part, " "); all[part[1]]++
    file = part[2]; sub(/:.*/, "", file); per[file " " part[1]]++
    if (total[id] > 0) { hit[part[1]]++; per_hit[file " " part[1]]++ } else print "not hit: " id
  }
  for (k in all) printf "%s %d %d\n", k, hit[k], all[k]
  for (k in per) if (k ~ /^rtl\//) printf "file %s %d %d\n", k, per_hit[k], per[k]
}
AWK
)
echo "$summary" | grep '^not hit' | sort -k3,3 -k4,4V >"$OUT/not_hit.txt"

# Per RTL file: line and branch points hit of all; a file made of continuous
# assignments without a condition has no point to show.
echo "$summary" | awk '$1 == "file" { printf "  %-26s %-8s %4d of %4d\n", $2, $3, $4, $5 }' | sort
for file in $(grep '^rtl/.*\.v$' rtl/ddr_cmd_monitor.f); do
  grep -q "^file $file " <<<"$summary" || echo "  $file: no line or branch point"
done

status=$tests_rc
if grep '^FAIL' <<<"$summary"; then status=1; fi
check() {
  local label=$1 kind=$2 target=$3 hit all
  read -r hit all < <(echo "$summary" | awk -v k="$kind" '$1 == k { print $2, $3 }')
  if [ -z "${all:-}" ] || [ "$all" -eq 0 ]; then
    echo "FAIL: $label coverage cannot be read"
    status=1
    return
  fi
  local pct=$((hit * 1000 / all))
  printf '%-9s %d of %d, %d.%d %%' "$label" "$hit" "$all" $((pct / 10)) $((pct % 10))
  if [ -n "$target" ] && [ "$pct" -lt $((target * 10)) ]; then
    echo "  FAIL: below $target %"
    status=1
  elif [ -z "$target" ] && [ "$hit" -ne "$all" ]; then
    echo "  FAIL: a cover point is at 0"
    status=1
  else
    echo "  ok"
  fi
}
check "lines" line "$LINE_TARGET"
check "branches" branch "$BRANCH_TARGET"
check "cover" cover ""
[ -s "$OUT/not_hit.txt" ] && echo "points not hit: $OUT/not_hit.txt"
exit "$status"
