#!/usr/bin/env bash
# Equivalence of a mutated module and the unchanged one: equiv.sh ID MODULE [BLACKBOX...]
set -euo pipefail
cd "$(dirname "$0")/../.."

id=$1 module=$2
shift 2
test=$(awk -F'\t' -v id="$id" '$1 == id {print $8}' dv/mutants/mutants.tsv)
work=$(realpath -m "${BUILD:-build}/mutants")
gold=$work/base-${test#unit/}
gate=$work/$id
if [[ ! -f $gate/state || ! -f $gold/state ]]; then
  echo "equiv: run dv/mutants/run.sh on the unit of mutant $id first" >&2
  exit 1
fi

# The RTL of the test's file list, without the testbench and its assertions
design() {
  local dir=$1 tb=$1/dv/$test/tb.f files
  shift
  files=$(cd "$dir" && awk '/^-f / {while ((getline line < $2) > 0) print line; next}
    /^[^+-]/ && !/^dv\//' "$tb" | sed "s|^|$dir/|" | tr '\n' ' ')
  echo "read_slang -D SYNTHESIS -I $dir/rtl/common --top $module ${*/#/--blackboxed-module } $files"
  echo "prep -flatten -top $module"
}

mkdir -p "$work/equiv"
config=$work/equiv/$id.eqy
{
  echo "[gold]"
  design "$gold" "$@"
  echo
  echo "[gate]"
  design "$gate" "$@"
  echo
  echo "[strategy sby]"
  echo "use sby"
  echo "depth 10"
  echo "engine smtbmc bitwuzla"
} >"$config"

cd "$work/equiv"
eqy -f -j "$(nproc)" "$id.eqy" >"$id.log" 2>&1 && verdict=equivalent || verdict="not proved"
echo "mutant $id: $verdict (log in $work/equiv/$id.log)"
[[ $verdict == equivalent ]]
