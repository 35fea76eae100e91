#!/usr/bin/env bash
# Test results and totals, where only failures missing from dv/known_issues.txt fail the run
set -euo pipefail

results=$1
shift
known_issues=dv/known_issues.txt
passed=0
failed=0
unexpected=0

is_known() {
  [[ -f $known_issues ]] && grep -Eq "^[[:space:]]*$1[[:space:]]*$" "$known_issues"
}

for test in "$@"; do
  verdict="failed"
  seconds="-"
  log="log in $results/$test.log"
  if [[ -f $results/$test.result ]]; then
    read -r verdict seconds <"$results/$test.result"
  else
    log="not run"
  fi

  note=""
  if [[ $verdict == passed ]]; then
    passed=$((passed + 1))
    if is_known "$test"; then note=", listed as a known issue"; fi
  else
    failed=$((failed + 1))
    if is_known "$test"; then
      note=", known issue"
    else
      unexpected=$((unexpected + 1))
      note=", $log"
    fi
  fi
  printf '%-24s %s (%s s%s)\n' "$test" "$verdict" "$seconds" "$note"
done

if (($# == 0)); then echo "no test found" >&2; fi
echo "$passed passed, $failed failed"
(($# > 0 && unexpected == 0))
