#!/usr/bin/env bash
# Coverage report of make coverage: merge, figures by unit, goal check
set -u -o pipefail

dir=$1
shift
tool=${VERILATOR_COVERAGE:-verilator_coverage}
goal=${COV_GOAL:?}
waivers=${COV_VLT:?}
known=dv/known_failures.txt
issues=doc/known_issues.rst

fail() {
  echo "FAIL coverage: $*"
  exit 1
}

# Test results
dats=()
failed=()
for name in "$@"; do
  [ -s "$dir/dat/$name.dat" ] || fail "no coverage data from top-$name"
  dats+=("$dir/dat/$name.dat")
  [ "$(cat "$dir/log/$name.status" 2> /dev/null)" = 0 ] || failed+=("top-$name")
done
[ ${#dats[@]} -gt 0 ] || fail "no tests"
echo "top-level tests run: $#, failed: ${#failed[@]}${failed[*]:+ (${failed[*]})}"

# Merge
rm -rf "$dir/unit" "$dir/annotate"
mkdir -p "$dir/unit"
merged=$dir/merged.dat
"$tool" --write "$dir/raw.dat" "${dats[@]}" || fail "verilator_coverage could not merge the counts"
header=$(head -n 1 "$dir/raw.dat")

# The keys of a data file separate fields with \001 and name from value with
# \002. A point is counted once per source position, over every instance,
# parameter set and build, so the hierarchy is dropped from each key and the
# module of the page loses its parameter suffix (csd_fifo__W16 to csd_fifo)
# before the second merge adds up the duplicates.
start=$'\002'
end=$'\001'
LC_ALL=C sed -E "s/(${end}page${start}[^${end}/]*\/[a-z0-9]+(_[a-z0-9]+)*)__[^${end}]*/\1/; s/${end}h${start}[^']*'/'/" \
  "$dir/raw.dat" > "$dir/source.dat"
! grep -a -q -E "${end}h${start}|page${start}[^${end}]*__" "$dir/source.dat" \
  || fail "a hierarchy or parameter suffix is left in $dir/source.dat"
"$tool" --write "$merged" "$dir/source.dat" || fail "verilator_coverage could not merge the points"
points_of() {
  echo "$header"
  grep -a -E "${start}rtl/($1)\\.sv${end}" "$merged" || true
}

# A file without points gives an empty summary, which counts as 0 of 0.
figures() {
  "$tool" --report summary "$1" \
    | awk -v name="$2" -v points=$(($(wc -l < "$1") - 1)) '
        $1 == "line" || $1 == "branch" {
          text = $0; sub(/.*[(]/, "", text); sub(/[)].*/, "", text); gsub(/ /, "", text)
          if (split(text, count, "/") == 2) { hit[$1] = count[1]; total[$1] = count[2] }
        }
        END {
          if (points > 0 && !("line" in total && "branch" in total)) exit 1
          print name, "line", hit["line"] + 0, total["line"] + 0
          print name, "branch", hit["branch"] + 0, total["branch"] + 0
        }'
}

# Units
all=""
for entry in ${COV_UNIT_MAP:?}; do
  all="$all${all:+|}${entry#*:}"
done
stray=$(grep -a -E "${start}rtl/[^${end}]*${end}" "$merged" \
  | grep -a -v -E "${start}rtl/[^${end}]*_chk\\.sv${end}" \
  | grep -a -c -v -E "${start}rtl/($all)\\.sv${end}")
[ "$stray" = 0 ] || fail "$stray points lie in rtl/ files that belong to no unit"
points_of "$all" > "$dir/rtl.dat"
for entry in $COV_UNIT_MAP; do
  unit=${entry%%:*}
  points_of "${entry#*:}" > "$dir/unit/$unit.dat"
  figures "$dir/unit/$unit.dat" "$unit"
done > "$dir/units.txt" || fail "verilator_coverage could not report a unit"
figures "$dir/rtl.dat" total > "$dir/total.txt" || fail "verilator_coverage could not report the total"
[ "$(wc -l < "$dir/units.txt")" = $((2 * $(wc -w <<< "$COV_UNIT_MAP"))) ] \
  || fail "the unit summaries of verilator_coverage were not understood"
[ "$(wc -l < "$dir/total.txt")" = 2 ] || fail "the total summary of verilator_coverage was not understood"

# Annotated sources and the list of points never hit
"$tool" --annotate "$dir/annotate" --annotate-min 1 "$dir/rtl.dat" > /dev/null \
  || fail "verilator_coverage could not annotate the sources"
tr "$end$start" '|=' < "$dir/rtl.dat" \
  | awk -F"'" '/^C / && $3 + 0 == 0 {
      n = split($2, field, "|")
      for (i = 1; i <= n; i++) { split(field[i], pair, "="); key[pair[1]] = pair[2] }
      print key["f"] ":" key["l"], key["t"], key["o"] }' \
  | sort -t: -k1,1 -k2,2n > "$dir/uncovered.txt"

# Table and goal
echo "counted: the RTL of rtl/ in both builds, without the bound checkers (rtl/*_chk.sv), the testbench and its monitors"
echo "waived: $(grep -c -E '^[[:space:]]*coverage_off' "$waivers") ranges in $waivers"
cat "$dir/units.txt" "$dir/total.txt" | awk -v goal="$goal" '
  function cell(hit, total) {
    if (total == 0) return sprintf("%15s", "none")
    return sprintf("%6d/%-6d %5.1f%%", hit, total, 100 * hit / total)
  }
  function need(hit, total) { n = int((goal * total + 99) / 100) - hit; return n > 0 ? n : 0 }
  BEGIN { printf "%-16s %-20s %-20s\n", "unit", "line points", "branch points" }
  {
    if (!($1 in seen)) { order[++units] = $1; seen[$1] = 1 }
    hit[$1, $2] = $3; total[$1, $2] = $4
  }
  END {
    for (u = 1; u <= units; u++) {
      name = order[u]
      if (name == "total") print ""
      printf "%-16s %-20s %-20s\n", name, cell(hit[name, "line"], total[name, "line"]),
        cell(hit[name, "branch"], total[name, "branch"])
    }
    for (u = 1; u <= units; u++) {
      name = order[u]
      for (k = 1; k <= 2; k++) {
        kind = k == 1 ? "line" : "branch"
        short = need(hit[name, kind], total[name, kind])
        if (short) printf "below %d%%: %s %s points, %d more needed\n", goal, name, kind, short
      }
    }
  }'
echo "points never hit: $(wc -l < "$dir/uncovered.txt") in $dir/uncovered.txt, annotated sources in $dir/annotate"

# Cover points
statements=$(cat rtl/*.sv | grep -c -E '(^|[^[:alnum:]_])cover[[:space:]]+property')
read -r user_hit user_total < <(grep -a "${start}user${end}" "$merged" \
  | awk -F"'" '{ total++; if ($3 + 0 > 0) hit++ } END { print hit + 0, total + 0 }')
if [ "$statements" = 0 ] && [ "$user_total" = 0 ]; then
  echo "cover points: none, rtl/ and its checkers contain no cover property"
elif [ "$user_total" = 0 ]; then
  fail "rtl/ contains $statements cover property statements but the runs counted none"
else
  echo "cover points: $user_hit of $user_total hit ($statements cover property statements in rtl/)"
fi

# Verdict
# A miss passes only when dv/known_failures.txt gives its reason and the
# known issues name it too.
misses=()
while read -r _ kind hit total; do
  if [ $((100 * hit)) -lt $((goal * total)) ]; then
    [ "$kind" = line ] && misses+=(coverage-lines) || misses+=(coverage-branches)
  fi
done < "$dir/total.txt"
status=0
for miss in "${misses[@]}"; do
  reason=$(awk -v name="$miss" '$1 == name { sub(/^[^ ]+ +/, ""); print }' "$known")
  if [ -n "$reason" ] && grep -q -F "$miss" "$issues"; then
    echo "listed miss $miss: $reason"
  else
    echo "FAIL $miss: the total is below $goal% and the miss is not listed in $known and $issues"
    status=1
  fi
done
for name in $(awk '$1 ~ /^coverage-/ { print $1 }' "$known"); do
  [[ " ${misses[*]} " == *" $name "* ]] || echo "note: $name is listed in $known but the goal is met"
done
if [ $status = 0 ] && [ ${#misses[@]} = 0 ]; then
  echo "PASS coverage: line and branch points at or above $goal% in total"
fi
exit $status
