#!/usr/bin/env bash
# Reads the flow's final reports under a pnr work folder: cell count, worst
# setup slack (slow corner) and hold slack (fast corner), violation counts and
# router DRC. Fails on a missing report or figure, a negative slack, a setup or
# hold violation, or a non-empty router DRC report.
set -euo pipefail
work=${1:?usage: report_summary.sh PNR_WORK_FOLDER}
find_rpt() { find "$work/reports" -name "$1" | head -n 1; }
fin=$(find_rpt 6_finish.rpt)
stat=$(find_rpt synth_stat.txt)
drc=$(find_rpt 5_route_drc.rpt)
for f in "$fin" "$stat" "$drc"; do [ -n "$f" ] || { echo "missing report under $work/reports" >&2; exit 1; }; done
# The slack line that follows a corner's path report: "<slack>   slack (MET|VIOLATED)".
slack_of() {
  awk -v kind="$1" -v corner="$2" '
    $0 ~ "report_checks -path_delay " kind "$" { in_rpt = 1; next }
    in_rpt && /^Corner:/ { ok = ($2 == corner) }
    in_rpt && ok && /slack \(/ { print $1; exit }' "$fin"
}
setup=$(slack_of max slow)
hold=$(slack_of min fast)
setup_viol=$(awk '/^setup violation count/ { print $4 }' "$fin")
hold_viol=$(awk '/^hold violation count/ { print $4 }' "$fin")
cells=$(awk '/cells$/ { print $1; exit }' "$stat")
for v in setup hold setup_viol hold_viol cells; do
  [ -n "${!v}" ] || { echo "figure not found: $v" >&2; exit 1; }
done
echo "cells after synthesis: $cells"
echo "worst setup slack, slow corner: $setup ns; setup violations: $setup_viol"
echo "worst hold slack, fast corner: $hold ns; hold violations: $hold_viol"
if [ -s "$drc" ]; then echo "router DRC: violations in $drc"; exit 1; fi
echo "router DRC: clean"
awk -v s="$setup" -v h="$hold" 'BEGIN { exit !(s >= 0 && h >= 0) }' || { echo "negative slack"; exit 1; }
[ "$setup_viol" -eq 0 ] && [ "$hold_viol" -eq 0 ]
