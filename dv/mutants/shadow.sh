#!/usr/bin/env bash
# A mutated module proved beside its original: shadow.sh GOLD MUTANT TOP LIST OUT
set -euo pipefail

gold=$(realpath "$1")
mutant=$(realpath "$2")
top=$3
list=$4
out=$(realpath -m "$5")
depth=${SHADOW_DEPTH:-20}

rm -rf "$out"
mkdir -p "$out"

# The copies may differ in one module only, which is read again under the name <module>_mutant
report=$(diff -rq "$gold/rtl" "$mutant/rtl" || true)
if [[ $(wc -l <<<"$report") -ne 1 || $report != "Files $gold/rtl/"*" differ" ]]; then
  echo "shadow: the copies must differ in exactly one RTL file" >&2
  exit 1
fi
changed=${report#"Files $gold/rtl/"}
changed=${changed%% and *}
file=$mutant/rtl/$changed
module=$(sed -nE 's/^[[:space:]]*module[[:space:]]+([A-Za-z0-9_]+).*/\1/p' "$file")
if [[ $(wc -w <<<"$module") -ne 1 ]]; then
  echo "shadow: rtl/$changed must hold exactly one module" >&2
  exit 1
fi
renamed=$out/${module}_mutant.sv
sed -E "s/^([[:space:]]*module[[:space:]]+)$module\b/\1${module}_mutant/" "$file" >"$renamed"

source "$(dirname "$0")/filelist.sh"
sources=$(expand "$gold" "$list" | tr '\n' ' ')

# A top that never places the mutated copy would prove nothing about it
top_file=$(grep -lE "^[[:space:]]*module[[:space:]]+$top\b" $(expand "$gold" "$list" | grep -v '^-I') |
  head -n 1 || true)
if [[ -z $top_file ]] || ! grep -qE "^[[:space:]]*${module}_mutant\b" "$top_file"; then
  echo "shadow: $top does not place ${module}_mutant" >&2
  exit 1
fi

cat >"$out/$top.sby" <<EOF
[options]
mode prove
depth $depth

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS --top $top $sources $renamed
hierarchy -top $top
opt_clean
async2sync
opt -fast
memory_map
opt_clean
EOF

# A timeout or an undecided induction leaves no PASS in the status
timeout "${SHADOW_TIMEOUT:-300}" sby -f -d "$out/sby" "$out/$top.sby" >"$out/sby.log" 2>&1 || true
if grep -q '^PASS' "$out/sby/status" 2>/dev/null; then
  echo "shadow: ${module}_mutant agrees with $module in $top, by k-induction at depth $depth"
  exit 0
fi
echo "shadow: $top not proved, see $out/sby.log" >&2
exit 1
