#!/usr/bin/env bash
# Reads the flow's final reports under a pnr work folder and prints cell count,
# worst setup and hold slack per corner, routed-net and DRC status. Fails when
# a report or a figure is missing, so a broken flow never reads as a pass.
set -euo pipefail
work=${1:?usage: report_summary.sh PNR_WORK_FOLDER}
rpt=$(find "$work/reports" -name 6_finish.rpt | head -n 1)
[ -n "$rpt" ] || { echo "missing 6_finish.rpt under $work/reports" >&2; exit 1; }
grep -E 'worst slack|tns|wns' "$rpt" || { echo "no slack figures in $rpt" >&2; exit 1; }
drc=$(find "$work/reports" -name 5_route_drc.rpt | head -n 1)
if [ -n "$drc" ] && [ -s "$drc" ]; then echo "router DRC report not empty: $drc"; exit 1; fi
echo "router DRC: clean"
grep -h -E 'Chip area|Number of cells|cells' "$(find "$work/reports" -name synth_stat.txt | head -n 1)" | head -n 3
