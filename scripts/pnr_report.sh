#!/usr/bin/env bash
set -euo pipefail

root=$1
shift
status=0

command -v jq >/dev/null 2>&1 || {
  echo "pnr report: jq is not installed" >&2
  exit 1
}

# A problem with the reports of one layout ends the line of that layout, not the table, so
# each check returns at once with the problem as its output.
metric() {
  local file=$1 key=$2 value
  [[ -f $file ]] || { echo "$file is missing"; return 1; }
  value=$(jq -er --arg key "$key" '.[$key]' "$file" 2>/dev/null) ||
    { echo "no $key in $file"; return 1; }
  [[ $value =~ ^-?[0-9]+(\.[0-9]+)?([eE][-+]?[0-9]+)?$ ]] ||
    { echo "cannot read $key '$value' in $file"; return 1; }
  echo "$value"
}

line() {
  local unit=$1 logs drc corners key verdict
  logs=$root/$unit/logs/asap7/$unit/base
  drc=$(metric "$logs/5_2_route.json" detailedroute__route__drc_errors) || { echo "$drc"; return 1; }

  # slack per corner, unrouted nets, cells and area, from the pnr: lines of the corner run
  corners=$logs/6_corners.log
  [[ -f $corners ]] || { echo "$corners is missing"; return 1; }
  declare -A figure=()
  while read -r text; do
    if [[ $text =~ ^pnr:\ (WC|BC)\ (setup|hold)\ (-?[0-9]+\.[0-9])$ ]]; then
      figure[${BASH_REMATCH[1]} ${BASH_REMATCH[2]}]=${BASH_REMATCH[3]}
    elif [[ $text =~ ^pnr:\ (unrouted|cells)\ ([0-9]+)$ ]]; then
      figure[${BASH_REMATCH[1]}]=${BASH_REMATCH[2]}
    elif [[ $text =~ ^pnr:\ area\ ([0-9]+\.[0-9])$ ]]; then
      figure[area]=${BASH_REMATCH[1]}
    else
      echo "cannot read '$text' in $corners"
      return 1
    fi
  done < <(grep '^pnr:' "$corners")
  for key in "WC setup" "WC hold" "BC setup" "BC hold" unrouted cells area; do
    [[ -n ${figure[$key]:-} ]] || { echo "no $key figure in $corners"; return 1; }
  done

  # every net routed, no DRC, no negative slack at either corner
  verdict=PASS
  if ((drc != 0 || figure[unrouted] != 0)) ||
    awk -v a="${figure[WC setup]}" -v b="${figure[WC hold]}" -v c="${figure[BC setup]}" \
      -v d="${figure[BC hold]}" 'BEGIN { exit !(a < 0 || b < 0 || c < 0 || d < 0) }'; then
    verdict=FAIL
  fi
  printf '%-24s %8d %10.1f %9s %9s %9s %9s %5d %9d %s\n' "$unit" "${figure[cells]}" \
    "${figure[area]}" "${figure[WC setup]}" "${figure[WC hold]}" "${figure[BC setup]}" \
    "${figure[BC hold]}" "$drc" "${figure[unrouted]}" "$verdict"
}

printf '%-24s %8s %10s %9s %9s %9s %9s %5s %9s %s\n' unit cells "area um2" "WC setup" "WC hold" \
  "BC setup" "BC hold" DRC unrouted verdict
passed=0
for unit in "$@"; do
  if ! text=$(line "$unit"); then
    printf '%-24s FAIL: %s\n' "$unit" "$text"
    status=1
  elif [[ $text == *PASS ]]; then
    echo "$text"
    passed=$((passed + 1))
  else
    echo "$text"
    status=1
  fi
done
echo "pnr: $passed of $# layouts pass"
exit "$status"
