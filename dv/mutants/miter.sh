#!/usr/bin/env bash
# Sequential miter of a surviving mutant, solved from reset: miter.sh GOLD MUTANT TOP LIST OUT [BOX..]
set -euo pipefail

gold=$(realpath "$1")
mutant=$(realpath "$2")
top=$3
list=$4
out=$(realpath -m "$5")
shift 5
boxes=("$@")

# Long temporary paths can hang the logic optimizer
export TMPDIR=/tmp

rm -rf "$out"
mkdir -p "$out"

source "$(dirname "$0")/filelist.sh"

# Each side is flattened with its boxes turned into ports, so both sides share a box's outputs
# and the miter compares its inputs
for side in gold mutant; do
  root=$([[ $side == gold ]] && echo "$gold" || echo "$mutant")
  {
    echo "read_slang -D SYNTHESIS --top $top ${boxes[*]/#/--blackboxed-module } $(expand "$root" "$list" | tr '\n' ' ')"
    echo "prep -flatten -top $top"
    echo "memory_map"
    echo "opt_clean"
    for box in "${boxes[@]}"; do echo "expose -evert t:$box"; done
    echo "rename $top $side"
    echo "write_rtlil $out/$side.il"
  } >"$out/$side.ys"
  if ! yosys -ql "$out/$side.log" "$out/$side.ys" >/dev/null 2>&1; then
    echo "miter: $side copy did not read, see $out/$side.log" >&2
    exit 1
  fi
done

# Every flop starts at zero and every input, reset included, is free from the first cycle. An x
# of the RTL becomes 0 on both sides alike.
cat >"$out/miter.ys" <<EOF
read_rtlil $out/gold.il
read_rtlil $out/mutant.il
miter -equiv -flatten gold mutant miter
hierarchy -top miter
async2sync
setundef -zero
flatten
techmap
opt -fast -keepdc
dffunmap
aigmap
setundef -zero -init
write_aiger -zinit $out/miter.aig
EOF
if ! yosys -ql "$out/miter.log" "$out/miter.ys" >/dev/null 2>&1; then
  echo "miter: no miter, see $out/miter.log" >&2
  exit 1
fi

timeout "${MITER_TIMEOUT:-1200}" yosys-abc -c "read_aiger $out/miter.aig; print_stats; dprove -v" \
  >"$out/dprove.log" 2>&1 || true
if grep -q '^Networks are equivalent' "$out/dprove.log"; then
  echo "miter: $top equivalent"
  exit 0
fi
verdict=$(grep -qi 'Networks are not equivalent' "$out/dprove.log" && echo "not equivalent" ||
  echo "undecided")
echo "miter: $top $verdict, see $out/dprove.log" >&2
exit 1
