#!/usr/bin/env bash
# One unit netlist against its RTL: signoff_equiv.sh TOP FOLDER LIST..
set -euo pipefail

top=$1
dir=$2
shift 2

rm -rf "$dir"
mkdir -p "$dir/in"
result=$dir/result
verdict() {
  echo "$top $1 cells=${cells:-0} synth_s=${synth_s:-0} equiv_s=${equiv_s:-0} rc=${2:-0}" >"$result"
}

# Synthesis and the reference read one copy of the sources, so edits during the run
# cannot make the two differ
copy_list() {
  local line
  while read -r line || [ -n "$line" ]; do
    line=${line%%#*}
    line=${line%%//*}
    line=$(echo $line)
    case $line in
      "") ;;
      -f\ *) copy_list "${line#-f }" ;;
      +incdir+*)
        line=${line#+incdir+}
        mkdir -p "$dir/src/${line%+}"
        cp -r "${line%+}/." "$dir/src/${line%+}/"
        echo "+incdir+$dir/src/${line%+}" ;;
      *)
        mkdir -p "$dir/src/$(dirname "$line")"
        cp "$line" "$dir/src/$line"
        echo "$dir/src/$line" ;;
    esac
  done <"$1"
}
{
  echo "+incdir+rtl/common"
  echo "-f rtl/common/common.f"
  for list in "$@"; do echo "-f $list"; done
} >"$dir/sources.f"
copy_list "$dir/sources.f" >"$dir/files.f"

# Synthesis as in make synth, plus the stages
start=$(date +%s)
if ! SYNTH_TOP=$top SYNTH_RESET=rst_ni SYNTH_LIST=$dir/files.f SYNTH_SDC=$SIGNOFF_SDC \
  SYNTH_OUT=$dir/in SYNTH_LIBS="$SIGNOFF_STD_LIBS $SIGNOFF_MACRO_LIBS" \
  SYNTH_DONT_USE="$SIGNOFF_DONT_USE" SYNTH_THREADS=$SIGNOFF_THREADS \
  SIGNOFF_STAGES=$dir/in/stages gatesyn tools/signoff_synth.tcl >"$dir/synth.log" 2>&1; then
  synth_s=$(($(date +%s) - start))
  verdict synthesis-failed 1
  exit 0
fi
synth_s=$(($(date +%s) - start))
cells=$(awk '$3 == "cells" {print $1; exit}' "$dir/in/cells.rpt")

# Reference: word-level RTL with the macros as cells of their Liberty files
macro_args=()
for lib in $SIGNOFF_MACRO_LIBS; do macro_args+=(--lib "$lib"); done
if ! gatesyn ref --top "$top" "${macro_args[@]}" -o "$dir/in/ref.v" \
  --findings "$dir/in/findings.txt" -f "$dir/files.f" >"$dir/ref.log" 2>&1; then
  verdict reference-failed 1
  exit 0
fi

# eqcheck refuses inputs in its own folder, so they stay in in/
quoted_libs=$(printf "'%s', " $SIGNOFF_STD_LIBS $SIGNOFF_MACRO_LIBS)
cat >"$dir/job.yaml" <<EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/$top.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${quoted_libs%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk_i']
hints: ['in/stages']
threads: $SIGNOFF_THREADS
budget_wall_s: $SIGNOFF_WALL
report_json: report.json
log_file: eqcheck.log
EOF

# The budget ends the search with exit 2, and timeout catches a run that overstays it
start=$(date +%s)
rc=0
(cd "$dir" && timeout $((SIGNOFF_WALL + 300)) eqcheck --config job.yaml) >"$dir/eqcheck.out" 2>&1 \
  || rc=$?
equiv_s=$(($(date +%s) - start))
case $rc in
  0) verdict passed 0 ;;
  1) verdict not-equivalent 1 ;;
  2) verdict no-answer 2 ;;
  124) verdict timed-out 124 ;;
  *) verdict refused "$rc" ;;
esac
