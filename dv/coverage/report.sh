#!/usr/bin/env bash
# Merge the coverage data of every test, keep the RTL and check it against the target
set -euo pipefail

cov=$1
target=$2
shift 2
report=$cov/report
cover_source=dv/coverage/tsk_cover_points.sv
exclusions=dv/coverage/exclusions
pass_line='^[A-Za-z0-9_]*:? *[0-9]+ passed, 0 failed'
mkdir -p "$report"

# Every test, and every block of a chip test, must have left its data
missing=0
declare -A judged
for data in "$@"; do
  folder=$(dirname "$data")
  if [[ ! -s $data ]]; then
    echo "coverage: no data in $data, log in $folder/run.log" >&2
    missing=1
  elif [[ -z ${judged[$folder]:-} ]] && ! grep -Eq "$pass_line" "$folder/run.log"; then
    echo "coverage: counted, but the test failed: $folder/run.log"
  fi
  judged[$folder]=1
done
((missing == 0)) || exit 1

# Exclusions. An entry is a path prefix, or a file with a line range (file:first-last) that
# drops the points whose line falls in it. An entry that matches no point fails the run, so that
# a stale range cannot hide new code.
while read -r entry reason; do
  [[ -z $entry || $entry == \#* ]] && continue
  [[ -n $reason ]] || { echo "coverage: exclusion $entry gives no reason" >&2; exit 1; }
done <"$exclusions"

# Keep rtl/ and drop the hierarchy and the parameter suffix of the module name, so that a point
# counts once over every instance, parameter set and test
verilator_coverage --write "$report/all.dat" "$@"
: >"$report/excluded.txt"
{
  head -n 1 "$report/all.dat"
  awk -v list="$exclusions" -v counts="$report/excluded.txt" '
    BEGIN {
      while ((getline text < list) > 0) {
        split(text, word, " ")
        if (word[1] == "" || word[1] ~ /^#/) continue
        entries++
        spec[entries] = word[1]
        path[entries] = word[1]
        low[entries] = 0
        high[entries] = -1
        if (match(word[1], /:[0-9]+-[0-9]+$/)) {
          path[entries] = substr(word[1], 1, RSTART - 1)
          split(substr(word[1], RSTART + 1), range, "-")
          low[entries] = range[1] + 0
          high[entries] = range[2] + 0
        }
      }
    }
    /^C / {
      delete field
      fields = split($0, pair, "\001")
      for (i = 2; i <= fields; i++) {
        split(pair[i], kv, "\002")
        field[kv[1]] = kv[2]
      }
      file = field["f"]
      line = field["l"] + 0
      if (substr(file, 1, 4) != "rtl/") next
      point = file SUBSEP line SUBSEP field["n"] SUBSEP field["t"] SUBSEP field["o"]
      for (e = 1; e <= entries; e++) {
        if ((high[e] < 0 && substr(file, 1, length(path[e])) == path[e]) ||
            (high[e] >= 0 && file == path[e] && line >= low[e] && line <= high[e])) {
          if (!(point in dropped)) hits[e]++
          dropped[point] = 1
          next
        }
      }
      print
    }
    END { for (e = 1; e <= entries; e++) printf "%-40s %d points\n", spec[e], hits[e] > counts }
  ' "$report/all.dat" | sed $'s/\x01h\x02[^\x01\']*//; s/__[A-Za-z0-9_]*\x01o\x02/\x01o\x02/'
} >"$report/rtl_instances.dat"
echo "excluded"
cat "$report/excluded.txt"
unused=$(awk '$2 == 0 {print $1}' "$report/excluded.txt" | tr '\n' ' ')
[[ -z $unused ]] || { echo "coverage: exclusions that match no point: $unused" >&2; exit 1; }
verilator_coverage --write "$report/rtl.dat" "$report/rtl_instances.dat"
verilator_coverage --write-info "$report/rtl.info" "$report/rtl.dat"
verilator_coverage --annotate "$report/annotate" "$report/rtl.dat" >/dev/null

# Hit and total lines and branches of the points whose file starts with $1
figures() {
  { head -n 1 "$report/rtl.dat"; grep -a -F $'\x01f\x02'"$1" "$report/rtl.dat" || true; } \
    >"$report/part.dat"
  verilator_coverage --report summary "$report/part.dat" | awk '
    $1 == "line" || $1 == "branch" {
      text = $0; sub(/.*\(/, "", text); sub(/\).*/, "", text); gsub(/ /, "", text)
      if (split(text, count, "/") == 2) found[$1] = count[1] " " count[2]
    }
    END {
      if (!("line" in found) || !("branch" in found)) exit 1
      print found["line"], found["branch"]
    }'
}

percent() { ((${2} > 0)) && awk -v h="$1" -v t="$2" 'BEGIN {printf "%.1f", 100 * h / t}' || echo "-"; }

row() {
  local line_hit line_total branch_hit branch_total
  read -r line_hit line_total branch_hit branch_total < <(figures "$1") \
    || { echo "coverage: no summary for $1" >&2; exit 1; }
  printf '%-40s %6s %5s/%-5s %6s %5s/%-5s\n' "$2" "$(percent "$line_hit" "$line_total")" \
    "$line_hit" "$line_total" "$(percent "$branch_hit" "$branch_total")" "$branch_hit" "$branch_total"
}

files=$(grep -ao $'\x01f\x02rtl/[^\x01]*' "$report/rtl.dat" | cut -c4- | sort -u)
header=$(printf '%-40s %6s %11s %6s %11s' "" "line %" "hit/total" "branch %" "hit/total")

{
  echo "$header"
  for unit in $(dirname $files | sort -u); do row "$unit/" "$unit"; done
  row "rtl/" "total"
} | tee "$report/units.txt"

{
  echo "$header"
  for file in $files; do row "$file" "$file"; done \
    | awk '{low = $4 == "-" || $2 + 0 < $4 + 0 ? $2 : $4; print low "\t" $0}' | sort -n | cut -f2-
} >"$report/files.txt"
echo "lowest files (all in $report/files.txt, annotated sources in $report/annotate)"
head -n 9 "$report/files.txt"

# Cover points, summed over instances and tests
grep -o 'TSK_COVER_POINT(c_[a-z0-9_]*' "$cover_source" | cut -d'(' -f2 >"$report/cover_names"
[[ -s $report/cover_names ]] || { echo "coverage: no cover points in $cover_source" >&2; exit 1; }
awk -v source="$cover_source" '
  FNR == NR { order[++names] = $1; next }
  /^C / {
    file = ""
    name = ""
    fields = split($0, pair, "\001")
    for (i = 2; i <= fields; i++) {
      split(pair[i], kv, "\002")
      if (kv[1] == "f") file = kv[2]
      if (kv[1] == "o") name = kv[2]
    }
    if (file != source) next
    count = $0
    sub(/.*\047 /, "", count)
    seen[name] = 1
    hits[name] += count
  }
  END {
    for (i = 1; i <= names; i++) {
      name = order[i]
      printf "%-32s %s\n", name, (name in seen) ? hits[name] : "missing"
    }
  }
' "$report/cover_names" "$report/all.dat" >"$report/cover.txt"
echo "cover points"
cat "$report/cover.txt"
unhit=$(awk '$2 == "missing" || $2 == 0 {print $1}' "$report/cover.txt" | tr '\n' ' ')

# Target
read -r line_hit line_total branch_hit branch_total < <(figures rtl/)
short=""
((line_total > 0 && line_hit * 100 >= target * line_total)) || short="$short lines"
((branch_total > 0 && branch_hit * 100 >= target * branch_total)) || short="$short branches"
status=0
if [[ -n $short ]]; then
  echo "coverage: below $target% for$short" >&2
  status=1
else
  echo "coverage: lines and branches of the RTL reach $target%"
fi
if [[ -n $unhit ]]; then
  echo "coverage: cover points not hit: $unhit" >&2
  status=1
else
  echo "coverage: every cover point is hit"
fi
exit $status
