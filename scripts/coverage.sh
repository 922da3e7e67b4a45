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

if ((missed)); then
  if grep -q $'^coverage\t' "$known" 2>/dev/null; then
    echo "known issue: coverage below ${target}%"
  else
    echo "coverage below ${target}% and not listed in dv/tests/known_issues.txt"
    status=1
  fi
fi
exit "$status"
