#!/usr/bin/env bash
set -euo pipefail

root=$1
shift
status=0

fail() {
  echo "pnr report: $*" >&2
  exit 1
}

command -v jq >/dev/null 2>&1 || fail "jq is not installed"

metric() {
  local file=$1 key=$2 value
  [[ -f $file ]] || fail "$file is missing"
  value=$(jq -er --arg key "$key" '.[$key]' "$file") || fail "no $key in $file"
  [[ $value =~ ^-?[0-9]+(\.[0-9]+)?([eE][-+]?[0-9]+)?$ ]] || fail "cannot read $key '$value' in $file"
  echo "$value"
}

printf '%-20s %8s %10s %9s %9s %9s %9s %5s %9s %s\n' unit cells "area um2" "WC setup" "WC hold" \
  "BC setup" "BC hold" DRC unrouted verdict
for unit in "$@"; do
  logs=$root/$unit/logs/asap7/$unit/base
  drc=$(metric "$logs/5_2_route.json" detailedroute__route__drc_errors)

  # slack per corner, unrouted nets, cells and area, from the pnr: lines of the corner run
  corners=$logs/6_corners.log
  [[ -f $corners ]] || fail "$corners is missing"
  declare -A figure=()
  while read -r line; do
    if [[ $line =~ ^pnr:\ (WC|BC)\ (setup|hold)\ (-?[0-9]+\.[0-9])$ ]]; then
      figure[${BASH_REMATCH[1]} ${BASH_REMATCH[2]}]=${BASH_REMATCH[3]}
    elif [[ $line =~ ^pnr:\ (unrouted|cells)\ ([0-9]+)$ ]]; then
      figure[${BASH_REMATCH[1]}]=${BASH_REMATCH[2]}
    elif [[ $line =~ ^pnr:\ area\ ([0-9]+\.[0-9])$ ]]; then
      figure[area]=${BASH_REMATCH[1]}
    else
      fail "cannot read '$line' in $corners"
    fi
  done < <(grep '^pnr:' "$corners")
  for key in "WC setup" "WC hold" "BC setup" "BC hold" unrouted cells area; do
    [[ -n ${figure[$key]:-} ]] || fail "no $key figure in $corners"
  done

  # every net routed, no DRC, no negative slack at either corner
  verdict=PASS
  if ((drc != 0 || figure[unrouted] != 0)) ||
    awk -v a="${figure[WC setup]}" -v b="${figure[WC hold]}" -v c="${figure[BC setup]}" \
      -v d="${figure[BC hold]}" 'BEGIN { exit !(a < 0 || b < 0 || c < 0 || d < 0) }'; then
    verdict=FAIL
    status=1
  fi
  printf '%-20s %8d %10.1f %9s %9s %9s %9s %5d %9d %s\n' "$unit" "${figure[cells]}" "${figure[area]}" \
    "${figure[WC setup]}" "${figure[WC hold]}" "${figure[BC setup]}" "${figure[BC hold]}" "$drc" \
    "${figure[unrouted]}" "$verdict"
  unset figure
done
exit "$status"
