#!/usr/bin/env bash
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
logs=$1
work=$(dirname "$logs")/report
testlist=$root/dv/tests/testlist.txt
known=$root/dv/tests/known_issues.txt
exclusions=$root/dv/coverage/exclusions.txt
target=90

fail() {
  echo "coverage: $*" >&2
  exit 1
}

command -v verilator_coverage >/dev/null 2>&1 || fail "verilator_coverage is not installed"
[[ -f $exclusions ]] || fail "$exclusions is missing"

# data of every listed test
status=0
data=()
while read -r name seed _; do
  [[ -z ${name:-} || $name == \#* ]] && continue
  id=$name.$seed
  log=$logs/$id.log
  if grep -q "^RESULT PASS $name $seed\$" "$log" 2>/dev/null && grep -q '^exit status 0$' "$log" &&
    [[ -s $logs/$id.dat ]]; then
    data+=("$logs/$id.dat")
  elif grep -qE "^$name(\.$seed)?[[:space:]]" "$known" 2>/dev/null; then
    echo "known issue: $name $seed failed"
    [[ -s $logs/$id.dat ]] && data+=("$logs/$id.dat")
  else
    echo "failed: $name $seed ($log)"
    status=1
  fi
done <"$testlist"
((${#data[@]} > 0)) || fail "no coverage data in $logs"

rm -rf "$work"
mkdir -p "$work"
verilator_coverage --write "$work/merged.dat" "${data[@]}"

# excluded lines: every line between `ifndef SYNTHESIS and its `endif, and the listed ranges
(
  cd "$root"
  for file in $(find rtl -name '*.sv' | sort); do
    awk -v f="$file" '
      depth == 0 && /^[[:space:]]*`ifndef[[:space:]]+SYNTHESIS/ { depth = 1; print f ":" NR; next }
      depth == 1 && /^[[:space:]]*`else/ { depth = 0; next }
      depth > 0 && /^[[:space:]]*`if(n)?def/ { depth++ }
      depth > 0 { print f ":" NR }
      depth > 0 && /^[[:space:]]*`endif/ { depth-- }
    ' "$file"
  done
  awk -F '\t' '!/^#/ && NF >= 2 {
      n = split($1, part, ":")
      if (n != 2 || split(part[2], span, "-") != 2 || span[1] !~ /^[0-9]+$/ || span[2] !~ /^[0-9]+$/) {
        print "bad exclusion: " $0 > "/dev/stderr"
        exit 1
      }
      for (line = span[1]; line <= span[2]; line++) print part[1] ":" line
    }' "$exclusions"
) >"$work/excluded.txt"

# rtl points by folder, excluded lines left out
awk -v work="$work" '
  NR == FNR { excluded[$0] = 1; next }
  /^C / {
    file = $0; sub(/^.*\001f\002/, "", file); sub(/\001.*$/, "", file)
    line = $0; sub(/^.*\001l\002/, "", line); sub(/\001.*$/, "", line)
    sub(/^\.\//, "", file)
    if (file !~ /^rtl\// || (file ":" line) in excluded) next
    split(file, part, "/")
    folder = part[1] "/" part[2]
    if (!(folder in seen)) {
      seen[folder] = 1
      print "# SystemC::Coverage-3" > (work "/" part[2] ".dat")
      print folder > (work "/folders.txt")
    }
    print >> (work "/" part[2] ".dat")
    print >> (work "/total.dat")
  }
  BEGIN { print "# SystemC::Coverage-3" > (work "/total.dat") }
' "$work/excluded.txt" "$work/merged.dat"
[[ -s $work/folders.txt ]] || fail "no rtl points in $work/merged.dat"

# line and branch figures against the target
missed=0
report() {
  local label=$1 file=$2 summary kind figure hit total verdict
  summary=$(verilator_coverage "$file")
  for kind in line branch; do
    figure=$(grep -E "^ +$kind +: " <<<"$summary") || fail "no $kind figure for $label"
    [[ $figure =~ :\ +([0-9.]+)%\ \(\ *([0-9]+)/\ *([0-9]+)\) ]] || fail "cannot read '$figure'"
    hit=${BASH_REMATCH[2]}
    total=${BASH_REMATCH[3]}
    ((total > 0)) || fail "no $kind points for $label"
    if ((hit * 100 >= total * target)); then
      verdict=PASS
    else
      verdict=MISS
      missed=1
    fi
    printf '%-12s %-7s %6s%% %7s %s\n' "$label" "$kind" "${BASH_REMATCH[1]}" "$hit/$total" "$verdict"
  done
}
for folder in $(sort "$work/folders.txt"); do
  report "$folder" "$work/${folder#rtl/}.dat"
done
report total "$work/total.dat"

# cover points of the testbench: bins hit and total per point, required points from the test plan
plan=$root/doc/test_plan.rst
cover_exclusions=$root/dv/coverage/cover_exclusions.txt
[[ -f $cover_exclusions ]] || fail "$cover_exclusions is missing"
awk '/^   \* - ``[a-z_]+\.[a-z_]+``$/ { gsub(/[ *`-]/, ""); name = $0; next }
  name != "" && /^     - yes$/ { print name } { name = "" }' "$plan" >"$work/required.txt"
[[ -s $work/required.txt ]] || fail "no required cover points found in $plan"
awk -F '\t' '!/^#/ && NF >= 2 { print $1 }' "$cover_exclusions" >"$work/cover_excluded.txt"
# a cover property of the design is a point named module.label with the single bin hit
awk '/^C / && /\001t\002covergroup/ {
    bin = $0; sub(/^.*\001h\002/, "", bin); sub(/'"'"' [0-9]+$/, "", bin)
    print bin, $NF
  }
  /^C / && /\001t\002user\001/ && /\001page\002v_user\// {
    point = $0; sub(/^.*\001page\002v_user\//, "", point); sub(/\001.*$/, "", point)
    label = $0; sub(/^.*\001o\002/, "", label); sub(/\001.*$/, "", label)
    print point "." label ".hit", $NF
  }' "$work/merged.dat" >"$work/bins.txt"
[[ -s $work/bins.txt ]] || fail "no cover points in $work/merged.dat"
awk -v required="$work/required.txt" -v excluded="$work/cover_excluded.txt" '
  BEGIN {
    while ((getline line < required) > 0) need[line] = 1
    while ((getline line < excluded) > 0) skip[line] = 1
  }
  {
    point = $1; sub(/\.[^.]*$/, "", point)
    if (!(point in total)) order[++points] = point
    if ($1 in skip) { total[point] += 0; next }
    total[point]++
    if ($2 > 0) hit[point]++; else holes[point] = holes[point] " " substr($1, length(point) + 2)
  }
  END {
    for (i = 1; i <= points; i++) {
      point = order[i]
      verdict = !(point in need) ? "reported" : hit[point] == total[point] ? "PASS" : "HOLE"
      printf "%-44s %4d/%-4d %s%s\n", point, hit[point], total[point], verdict, verdict == "PASS" ? "" : holes[point]
      if (verdict == "HOLE") failed = 1
    }
    for (point in need) if (!(point in total)) { print point " is required and has no data"; failed = 1 }
    exit failed
  }' "$work/bins.txt" || { echo "a required cover point has a hole"; status=1; }

if ((missed)); then
  if grep -q $'^coverage\t' "$known" 2>/dev/null; then
    echo "known issue: coverage below ${target}%"
  else
    echo "coverage below ${target}% and not listed in dv/tests/known_issues.txt"
    status=1
  fi
fi
exit "$status"
