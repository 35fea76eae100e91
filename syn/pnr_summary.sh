#!/usr/bin/env bash
# Table of the layouts; fails on a failed or missing top
set -uo pipefail

dir=$1
shift

status=0
printf '%-16s %-8s %10s %8s %8s %9s %9s %9s %9s %6s %8s\n' top verdict cells area util \
  setup_WC hold_WC setup_BC hold_BC drc seconds
for top in "$@"; do
  result=$dir/$top/result
  if [ ! -s "$result" ]; then
    printf '%-16s %-8s\n' "$top" missing
    status=1
    continue
  fi
  read -r verdict rest <"$result"
  [ "$verdict" = passed ] || status=1
  awk -v top="$top" -v verdict="$verdict" '{
    for (i = 2; i < NF; i += 2) value[$i] = $(i + 1)
    cells = ("cells" in value) ? value["cells"] : value["synth_cells"]
    printf "%-16s %-8s %10s %8s %8s %9s %9s %9s %9s %6s %8s\n", top, verdict, cells,
      value["cell_area"], value["utilization"], value["setup_WC"], value["hold_WC"],
      value["setup_BC"], value["hold_BC"], value["drc"], value["seconds"]
  }' "$result"
done
exit $status
