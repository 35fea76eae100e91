#!/usr/bin/env bash
# Table of the unit layouts; fails on a failed or missing unit, and on a skipped one that was asked for
set -uo pipefail

dir=$1
asked=$2
shift 2

status=0
printf '%-10s %-8s %10s %8s %8s %9s %9s %9s %9s %6s %8s\n' unit verdict cells area util \
  setup_WC hold_WC setup_BC hold_BC drc seconds
for unit in "$@"; do
  result=$dir/$unit/result
  if [ ! -s "$result" ]; then
    printf '%-10s %-8s\n' "$unit" missing
    status=1
    continue
  fi
  read -r verdict rest <"$result"
  case $verdict in
    passed) ;;
    skipped) [ "$asked" = all ] || status=1 ;;
    *) status=1 ;;
  esac
  awk -v unit="$unit" -v verdict="$verdict" '{
    for (i = 2; i < NF; i += 2) value[$i] = $(i + 1)
    cells = ("cells" in value) ? value["cells"] : value["synth_cells"]
    printf "%-10s %-8s %10s %8s %8s %9s %9s %9s %9s %6s %8s\n", unit, verdict, cells,
      value["cell_area"], value["utilization"], value["setup_WC"], value["hold_WC"],
      value["setup_BC"], value["hold_BC"], value["drc"], value["seconds"]
  }' "$result"
done
exit $status
