#!/usr/bin/env bash
# Mutant runs on copies of the RTL, under $BUILD/mutants: run.sh --all, or run.sh UNIT|ID...
set -euo pipefail
cd "$(dirname "$0")/../.."

export ROOT=$PWD
export WORK=${BUILD:-build}/mutants
export MUTANT_TIMEOUT=${MUTANT_TIMEOUT:-300}
jobs=${MUTANT_JOBS:-$(nproc)}
export KILLED='[0-9]+ passed, [1-9][0-9]* failed|(assertion|elaboration check) [a-z0-9_]+ failed'
KILLED+='| is unknown|watchdog'
table=dv/mutants/mutants.tsv
waivers=dv/mutants/waivers.txt
equivalents=dv/mutants/equivalent.txt

# A copy of rtl/ and of the test's folder, with the named line changed, runs that test through
# the Makefile. Only the messages of the testbenches and of tsk_assert.svh make a kill, and a
# test that fails without one of them is taken as a build error.
run_job() {
  local job=$1 test=$2 file=$3 line=$4 old=$5 new=$6
  local dir=$WORK/${job:?} name=${test#unit/} state note=
  rm -rf "$dir"
  mkdir -p "$dir/dv/unit"
  cp -r rtl "$dir/rtl"
  cp -r "dv/$test" "$dir/dv/unit/$name"

  # The rest of the tree is shared, since benches reach into it (sw/ for register headers)
  local entry
  for entry in * dv/*; do
    case $entry in
      rtl | dv | build | "${WORK%%/*}" | dv/unit) ;;
      *) ln -s "$ROOT/$entry" "$dir/$entry" ;;
    esac
  done

  if [[ -n $file ]]; then
    local found
    found=$(OLD=$old awk '{sub(/\/\/.*/, ""); gsub(/^ +| +$/, "")}
      $0 == ENVIRON["OLD"] {print FNR}' "$dir/$file")
    # A moved line is taken at its match nearest to the recorded line
    if ! grep -qx "$line" <<<"$found"; then
      if [[ -n $found ]]; then
        found=$(LINE=$line awk '{d = $1 - ENVIRON["LINE"]; if (d < 0) d = -d}
          NR == 1 || d < best {best = d; at = $1} END {print at}' <<<"$found")
        note="moved to line $found"
        line=$found
      else
        printf 'line gone\t-\t\n' >"$dir/state"
        return
      fi
    fi
    OLD=$old NEW=$new LINE=$line awk '
      FNR == ENVIRON["LINE"] {
        at = index($0, ENVIRON["OLD"])
        $0 = substr($0, 1, at - 1) ENVIRON["NEW"] substr($0, at + length(ENVIRON["OLD"]))
      }
      {print}' "$dir/$file" >"$dir/mutated.sv"
    mv "$dir/mutated.sv" "$dir/$file"
  fi

  # The goal goes in a makefile of its own rather than --eval, which MAKEFLAGS would hand on
  # to the make that Verilator runs for its C++ build
  printf '.SECONDEXPANSION:\nmutant: $$(RESULTS)/unit/%s.result\n' "$name" >"$dir/mutant.mk"
  make --no-print-directory -C "$dir" -f "$ROOT/Makefile" -f mutant.mk BUILD=out \
    TEST_TIMEOUT="$MUTANT_TIMEOUT" mutant >"$dir/make.log" 2>&1 || true
  local result log verdict seconds
  result=$(compgen -G "$dir/out/test/*/unit/$name.result" || true)
  log=${result%.result}.log
  read -r verdict seconds <"$result" || { verdict=none seconds=-; }

  if [[ $verdict == passed ]]; then
    state=$([[ -n $file ]] && echo survived || echo passed)
  elif [[ -z $file ]]; then
    state=failed
  elif [[ $seconds != - ]] && ((seconds >= MUTANT_TIMEOUT)); then
    state=timeout
  elif grep -Eq "$KILLED" "$log"; then
    state=killed
  else
    state="build error"
  fi

  # Cut long logs to their ends, since a failing bench can log for ever
  if [[ -f $log ]] && (($(stat -c %s "$log") > 10000000)); then
    { head -n 500 "$log" && echo "[log cut]" && tail -n 100 "$log"; } >"$log.cut"
    mv "$log.cut" "$log"
  fi
  printf '%s\t%s\t%s\n' "$state" "$seconds" "$note" >"$dir/state"
}
export -f run_job

if [[ ${1:-} == --all ]]; then
  units=$(awk -F'\t' 'NR > 1 {print $2}' "$table" | sort -u)
else
  units="$*"
fi
if [[ -z $units ]]; then
  echo "mutants: no unit given"
  exit 0
fi

# A number names one row, any other word a unit
rows=$(awk -F'\t' -v units=" $(echo $units) " \
  'NR > 1 && (index(units, " " $2 " ") || index(units, " " $1 " "))' "$table")
if [[ -z $rows ]]; then
  echo "mutants: no row for" $units
  exit 0
fi
tests=$(cut -f8 <<<"$rows" | sort -u)
mkdir -p "$WORK"
start=$(date +%s)

# Each test also runs unchanged, since a mutant only counts against a test that passes
{
  for test in $tests; do printf 'base-%s\0%s\0\0\0\0\0' "${test#unit/}" "$test"; done
  while IFS=$'\t' read -r id unit file line kind old new test; do
    printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$test" "$file" "$line" "$old" "$new"
  done <<<"$rows"
} | xargs -0 -n 6 -P "$jobs" bash -c 'run_job "$@"' run_job

# A survivor of equivalent.txt is proved against the unchanged copy of its test, by the
# equivalence checker, by the miter of miter.sh or beside its original by shadow.sh. A black box
# must have the same source in both copies, because the proof compares only its pins.
prove() {
  local id=$1 name=$2 method top list boxes box file
  read -r _ method top list boxes < <(awk -v id="$id" '$1 == id' "$equivalents")
  for box in $boxes; do
    file=$(grep -rlE "^[[:space:]]*module[[:space:]]+$box\b" "$WORK/base-$name/rtl" | head -n 1)
    if [[ -z $file ]] || ! cmp -s "$file" "$WORK/$id/rtl/${file#"$WORK/base-$name/rtl/"}"; then
      echo "mutants: black box $box of mutant $id differs between the copies or is missing" >&2
      return 1
    fi
  done
  case $method in
    checker)
      [[ -n ${MUTANT_CHECKER:-} ]] || { echo "mutants: no equivalence checker given" >&2; return 1; }
      "$MUTANT_CHECKER" "$WORK/base-$name" "$WORK/$id" "$top" "$list" "$WORK/proof/$id" $boxes ;;
    miter)
      dv/mutants/miter.sh "$WORK/base-$name" "$WORK/$id" "$top" "$list" "$WORK/proof/$id" $boxes ;;
    shadow)
      dv/mutants/shadow.sh "$WORK/base-$name" "$WORK/$id" "$top" "$list" "$WORK/proof/$id" ;;
    *)
      echo "mutants: unknown proof '$method' for mutant $id" >&2
      return 1 ;;
  esac
}

# Results
waived=$(grep -Ev '^[[:space:]]*(#|$)' "$waivers" 2>/dev/null | awk '{print $1}' || true)
proved=$(grep -Ev '^[[:space:]]*(#|$)' "$equivalents" 2>/dev/null | awk '{print $1}' || true)
status=0
if (($(wc -w <<<"$waived") > 2)); then
  echo "mutants: more than two waivers" >&2
  status=1
fi

summary=$WORK/results.tsv
printf 'id\tunit\tkind\ttest\tresult\tseconds\tnote\n' >"$summary"
while IFS=$'\t' read -r id unit file line kind old new test; do
  IFS=$'\t' read -r state seconds note <"$WORK/$id/state"
  IFS=$'\t' read -r base _ <"$WORK/base-${test#unit/}/state"
  if [[ $base != passed ]]; then
    state=uncounted
    note="$test fails unchanged${note:+, $note}"
    [[ ${1:-} == --all ]] || status=1
  elif grep -qx "$id" <<<"$waived"; then
    note="waived${note:+, $note}"
  elif [[ $state == survived ]] && grep -qx "$id" <<<"$proved"; then
    if prove "$id" "${test#unit/}" </dev/null >"$WORK/$id/proof.log" 2>&1; then
      state=equivalent
    else
      note="proof failed, see $WORK/$id/proof.log${note:+, $note}"
      status=1
    fi
  elif [[ $state != killed ]]; then
    status=1
  fi
  printf '%s\t' "$id" "$unit" "$kind" "$test" "$state" "$seconds" >>"$summary"
  printf '%s\n' "$note" >>"$summary"
done <<<"$rows"

column -t -s $'\t' "$summary"
echo "mutants: $(grep -c $'\tkilled\t' "$summary" || true) of $(($(wc -l <"$summary") - 1)) killed," \
  "$(grep -c $'\tequivalent\t' "$summary" || true) proved equivalent," \
  "$(grep -c $'\twaived' "$summary" || true) waived," \
  "$(grep -c $'\tuncounted\t' "$summary" || true) not counted in $(($(date +%s) - start)) s"
exit "$status"
