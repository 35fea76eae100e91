#!/usr/bin/env bash
# A surviving mutant against the unchanged RTL: mutant_equiv.sh GOLD MUTANT TOP LIST OUT [BOX..]
set -euo pipefail

gold=$(realpath "$1")
mutant=$(realpath "$2")
top=$3
list=$4
out=$(realpath -m "$5")
shift 5
boxes=("$@")
tools=$(dirname "$(realpath "${BASH_SOURCE[0]}")")

rm -rf "$out"
mkdir -p "$out/in"

box_args=()
for box in "${boxes[@]}"; do box_args+=(--blackbox "$box"); done
lib_args=()
for lib in $MUTANT_STD_LIBS $MUTANT_MACRO_LIBS; do lib_args+=(--lib "$lib"); done
macro_args=()
for lib in $MUTANT_MACRO_LIBS; do macro_args+=(--lib "$lib"); done
dont_use_args=()
for pattern in $MUTANT_DONT_USE; do dont_use_args+=(--dont-use "$pattern"); done

# Reference of the unchanged copy, netlist of the mutated one, each read in its own folder. The
# mutated copy keeps its three-copy registers apart as make synth does. As an SDC file the keep
# only warns when it fails, so a warning of it fails the run.
if ! (cd "$gold" && gatesyn ref --top "$top" "${box_args[@]}" "${macro_args[@]}" \
  -o "$out/in/ref.v" --findings "$out/in/findings.txt" -f "$list") >"$out/ref.log" 2>&1; then
  echo "mutant_equiv: reference failed, see $out/ref.log" >&2
  exit 1
fi
if ! (cd "$mutant" && gatesyn --top "$top" "${box_args[@]}" "${lib_args[@]}" \
  "${dont_use_args[@]}" --same-polarity --threads "${MUTANT_THREADS:-4}" --sdc "$tools/tmr_keep.tcl" \
  -o "$out/in/net.v" -f "$list") >"$out/synth.log" 2>&1; then
  echo "mutant_equiv: synthesis failed, see $out/synth.log" >&2
  exit 1
fi
if grep -q 'SDC-002' "$out/synth.log"; then
  echo "mutant_equiv: the three copies were not kept, see $out/synth.log" >&2
  exit 1
fi

quoted_libs=$(printf "'%s', " $MUTANT_STD_LIBS $MUTANT_MACRO_LIBS)
cat >"$out/job.yaml" <<EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${quoted_libs%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk_i']
threads: ${MUTANT_THREADS:-4}
budget_wall_s: ${MUTANT_WALL:-900}
report_json: report.json
log_file: eqcheck.log
EOF

# Exit 2 is no answer, which is no proof
rc=0
(cd "$out" && timeout $((${MUTANT_WALL:-900} + 300)) eqcheck --config job.yaml) \
  >"$out/eqcheck.out" 2>&1 || rc=$?
grep -o 'Verdict: .*' "$out/eqcheck.out" >"$out/verdict.txt" || true
if ((rc != 0)); then
  echo "mutant_equiv: $top not proved (exit $rc), see $out/eqcheck.out" >&2
  exit 1
fi
echo "mutant_equiv: $top equivalent"
