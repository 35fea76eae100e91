#!/usr/bin/env bash
# Pass or fail of a routed block from the figures of route_checks.tcl
set -euo pipefail

report=${1:?usage: check_route.sh 6_route_checks.rpt 5_2_route.log}
route_log=${2:?usage: check_route.sh 6_route_checks.rpt 5_2_route.log}
if [ ! -s "$report" ]; then
  echo "report_missing $report"
  exit 1
fi

# The count after the last pass of the detailed router, which the report of route_checks.tcl
# must agree with
route_drc=$(sed -n 's/.*DRT-0199\] *Number of violations = \([0-9][0-9]*\)\.*$/\1/p' "$route_log" 2>/dev/null \
  | tail -n 1 || true)

# Every figure must be there, so a step that wrote nothing fails too
awk '
  { value[$1] = $2; line = line " " $1 " " $2 }
  END {
    ok = 1
    line = line " route_log_drc " route_drc
    if (route_drc != value["drc"]) ok = 0
    split("cells cell_area core_area utilization routed drc setup_WC hold_WC setup_BC hold_BC", keys, " ")
    for (i = 1; i in keys; i++) {
      key = keys[i]
      if (!(key in value) || value[key] == "") { line = line " " key "_missing"; ok = 0 }
    }
    if (value["routed"] != "1") ok = 0
    if (value["drc"] !~ /^[0-9]+$/ || value["drc"] != 0) ok = 0
    split("setup_WC hold_WC setup_BC hold_BC", slacks, " ")
    for (i = 1; i in slacks; i++) {
      slack = value[slacks[i]]
      if (slack !~ /^-?[0-9]+(\.[0-9]+)?$/ || slack + 0 < 0 || slack + 0 > 1e20) ok = 0
    }
    print substr(line, 2)
    exit !ok
  }' route_drc="${route_drc:-missing}" "$report"
