#!/usr/bin/env bash
# Reads the flow's reports under a work folder. Default: the final reports (cell
# count, setup slack slow, hold slack fast, violation counts, router DRC); fails on
# a missing report or figure, a negative slack, a violation or router DRC. --synth:
# the floorplan report (cell count, setup slack slow); fails on a missing figure.
set -euo pipefail
mode=final
if [ "${1:-}" = --synth ]; then mode=synth; shift; fi
work=${1:?usage: report_summary.sh [--synth] WORK_FOLDER}
find_rpt() { find "$work/reports" -name "$1" | head -n 1; }
need() { for v in "$@"; do [ -n "${!v}" ] || { echo "not found under $work/reports: $v" >&2; exit 1; }; done; }
# The slack line that follows a corner's path report: "<slack>   slack (MET|VIOLATED)".
slack_of() {
  awk -v kind="$2" -v corner="$3" '
    $0 ~ "report_checks -path_delay " kind "$" { in_rpt = 1; next }
    in_rpt && /^=====/ { in_rpt = 0 }
    in_rpt && /^Corner:/ { ok = ($2 == corner) }
    in_rpt && ok && /slack \(/ { print $1; exit }' "$1"
}
# Capture edge of the setup path: the clock period the slack was measured at.
period_of() {
  awk '/report_checks -path_delay max$/ { in_rpt = 1; next }
    in_rpt && /clock .* \(rise edge\)/ && $2 > 0 { print $2; exit }' "$1"
}
stat=$(find_rpt synth_stat.txt)
need stat
cells=$(awk '/cells$/ { print $1; exit }' "$stat")
if [ $mode = synth ]; then
  floorplan=$(find_rpt 2_floorplan_final.rpt)
  need floorplan
  setup=$(slack_of "$floorplan" max slow)
  period=$(period_of "$floorplan")
  need cells setup period
  echo "cells after synthesis: $cells"
  echo "worst setup slack, slow corner, floorplan, clock period $period ns: $setup ns"
  exit 0
fi
fin=$(find_rpt 6_finish.rpt)
drc=$(find_rpt 5_route_drc.rpt)
need fin drc
setup=$(slack_of "$fin" max slow)
hold=$(slack_of "$fin" min fast)
period=$(period_of "$fin")
setup_viol=$(awk '/^setup violation count/ { print $4 }' "$fin")
hold_viol=$(awk '/^hold violation count/ { print $4 }' "$fin")
need setup hold period setup_viol hold_viol cells
echo "cells after synthesis: $cells"
echo "worst setup slack, slow corner, clock period $period ns: $setup ns; setup violations: $setup_viol"
echo "worst hold slack, fast corner: $hold ns; hold violations: $hold_viol"
if [ -s "$drc" ]; then echo "router DRC: violations in $drc"; exit 1; fi
echo "router DRC: clean"
awk -v s="$setup" -v h="$hold" 'BEGIN { exit !(s >= 0 && h >= 0) }' || { echo "negative slack"; exit 1; }
[ "$setup_viol" -eq 0 ] && [ "$hold_viol" -eq 0 ]
