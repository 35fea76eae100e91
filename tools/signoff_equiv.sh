#!/usr/bin/env bash
# One routed netlist against its RTL: signoff_equiv.sh NAME MODULE FOLDER LAYOUT LIST [NAME=VALUE..]
set -euo pipefail

name=$1
top=$2
dir=$(realpath -m "$3")
layout=$4
list=$5
shift 5
params=("$@")
repo=$PWD

rm -rf "$dir"
mkdir -p "$dir/in" "$dir/src/syn"
result=$dir/result
verdict() {
  echo "$name $1 module=$top layout=${layout_verdict:-none} synth_cells=${synth_cells:-0} routed_cells=${routed_cells:-0}" \
    "physical=${physical:-0} synth_s=${synth_s:-0} equiv_s=${equiv_s:-0} rc=${2:-0}" >"$result"
}

# The layout must have ended, and the flow must have reached its final netlist
base=$layout/flow/results/asap7/$top/base
if [ ! -s "$layout/result" ]; then
  verdict layout-missing 1
  exit 0
fi
cp "$layout/result" "$dir/layout_result"
layout_verdict=$(cut -d' ' -f1 "$dir/layout_result")
if [ ! -d "$layout/flow/results/asap7/$top" ] && [ -n "$(ls "$layout/flow/results/asap7" 2>/dev/null)" ]; then
  verdict module-differs 1
  exit 0
fi
if [ ! -s "$base/6_final.v" ] || [ ! -s "$base/1_2_yosys.v" ]; then
  verdict netlist-missing 1
  exit 0
fi
cp "$base/6_final.v" "$dir/in/final.v"
cp "$base/1_2_yosys.v" "$dir/in/given.v"
md5sum "$dir/in/final.v" "$dir/in/given.v" >"$dir/netlists.md5"

# Synthesis and the reference read one copy of the sources, under the same relative paths as
# the layout's synthesis, so edits during the run cannot make the two differ
copy_entries() {
  local line
  while read -r line || [ -n "$line" ]; do
    line=${line%%#*}
    line=${line%%//*}
    line=$(echo $line)
    case $line in
      "") ;;
      -f\ *)
        line=${line#-f }
        mkdir -p "$dir/src/$(dirname "$line")"
        cp "$line" "$dir/src/$line" || return 1
        copy_entries "$line" || return 1 ;;
      +incdir+*)
        line=${line#+incdir+}
        mkdir -p "$dir/src/${line%+}"
        cp -r "${line%+}/." "$dir/src/${line%+}/" || return 1 ;;
      *)
        mkdir -p "$dir/src/$(dirname "$line")"
        cp "$line" "$dir/src/$line" || return 1 ;;
    esac
  done <"$1"
}
printf '+incdir+rtl/common\n-f rtl/common/common.f\n-f %s\n' "$list" >"$dir/src/files.f"
if ! copy_entries "$dir/src/files.f" 2>"$dir/copy.log"; then
  verdict sources-missing 1
  exit 0
fi
cp "$SIGNOFF_SDC" "$dir/src/syn/"

# Synthesis as in make pnr, plus the stages. It is deterministic, so its netlist must equal
# the one the flow was given, byte for byte, or the stages do not belong to this layout.
start=$(date +%s)
if ! (cd "$dir/src" && SYNTH_TOP=$top SYNTH_PARAMS="${params[*]}" SYNTH_RESET=rst_ni \
  SYNTH_LIST=files.f SYNTH_SDC=syn/$(basename "$SIGNOFF_SDC") SYNTH_OUT="$dir/in" \
  SYNTH_LIBS="$SIGNOFF_STD_LIBS $SIGNOFF_MACRO_LIBS" SYNTH_DONT_USE="$SIGNOFF_DONT_USE" \
  SYNTH_THREADS=$SIGNOFF_THREADS SIGNOFF_STAGES="$dir/in/stages" \
  gatesyn "$repo/tools/signoff_synth.tcl") >"$dir/synth.log" 2>&1; then
  synth_s=$(($(date +%s) - start))
  verdict synthesis-failed 1
  exit 0
fi
synth_s=$(($(date +%s) - start))
synth_cells=$(awk '$3 == "cells" {print $1; exit}' "$dir/in/cells.rpt")
if ! cmp -s "$dir/in/$top.v" "$dir/in/given.v"; then
  verdict synthesis-differs 1
  exit 0
fi

# Physical-only cells (fillers, taps, decaps) have supply pins alone in the LEF. An instance of
# one is dropped if it connects no signal, and anything else stays for the checker to judge.
awk -v lefs="$SIGNOFF_LEFS" '
  BEGIN {
    count = split(lefs, files, " ")
    for (i = 1; i <= count; i++) {
      while ((getline line < files[i]) > 0) {
        split(line, word, " ")
        if (word[1] == "MACRO") { macro = word[2]; pins[macro] += 0; supplies[macro] += 0 }
        else if (word[1] == "PIN") { pin = word[2]; pins[macro]++ }
        else if (word[1] == "USE" && pin != "" && word[2] ~ /^(POWER|GROUND)/) {
          supply[macro, pin] = 1
          supplies[macro]++
        } else if (word[1] == "END" && word[2] == pin) pin = ""
      }
      close(files[i])
    }
    for (macro in pins) physical[macro] = pins[macro] == supplies[macro]
  }
  held == "" && ($1 in physical) && physical[$1] && $3 ~ /^\(/ { held = $0; cell = $1; next_line = 1 }
  held != "" {
    if (!next_line) held = held "\n" $0
    next_line = 0
    if ($0 !~ /;[[:space:]]*$/) next
    text = held
    signal = 0
    while (match(text, /\.[A-Za-z0-9_]+\([^)]/)) {
      pin = substr(text, RSTART + 1, RLENGTH - 3)
      if (!((cell, pin) in supply)) signal = 1
      text = substr(text, RSTART + RLENGTH)
    }
    if (signal) print held; else dropped++
    held = ""
    next
  }
  { print }
  END { print dropped + 0 > "/dev/stderr" }
' "$dir/in/final.v" >"$dir/in/routed.v" 2>"$dir/physical.txt" || {
  verdict netlist-unread 1
  exit 0
}
physical=$(cat "$dir/physical.txt")
routed_cells=$(awk '$1 ~ /^[A-Za-z_][A-Za-z0-9_]*$/ && $1 !~ /^(module|input|output|inout|wire|assign)$/ \
  && ($2 ~ /^\\/ || $3 ~ /^\(/) {count++} END {print count + 0}' "$dir/in/routed.v")

# Reference: word-level RTL at the layout's parameters, with the macros as cells of their
# Liberty files
ref_args=()
for lib in $SIGNOFF_MACRO_LIBS; do ref_args+=(--lib "$lib"); done
for param in "${params[@]}"; do ref_args+=(-G "$param"); done
if ! (cd "$dir/src" && gatesyn ref --top "$top" "${ref_args[@]}" -o "$dir/in/ref.v" \
  --findings "$dir/in/findings.txt" -f files.f) >"$dir/ref.log" 2>&1; then
  verdict reference-failed 1
  exit 0
fi

# eqcheck refuses inputs in its own folder, so they stay in in/
quoted_libs=$(printf "'%s', " $SIGNOFF_STD_LIBS $SIGNOFF_MACRO_LIBS)
cat >"$dir/job.yaml" <<EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/routed.v', 'in/ref.v.boxes']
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
grep -o 'Verdict: .*' "$dir/eqcheck.out" >"$dir/claim.txt" || true
case $rc in
  0) verdict passed 0 ;;
  1) verdict not-equivalent 1 ;;
  2) verdict no-answer 2 ;;
  124) verdict timed-out 124 ;;
  *) verdict refused "$rc" ;;
esac
