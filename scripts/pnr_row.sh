#!/usr/bin/env bash
# one layout of syn/pnr_units.txt through the flow and the corner timing, its output in a log
set -euo pipefail

unit=$1
table=$2
root=$3
config=$4
corners=$5
alone_cells=$6
route_slots=$7

row=$(awk -v unit="$unit" '$1 == unit' "$table")
if [[ -z $row ]]; then
  echo "pnr: no row for $unit in $table"
  exit 1
fi
read -r _ module utilization tokens <<< "$row"

# A shell row lays out the logic of a parent module around its children, and every module
# with a row of its own is a black box whose pins become ports of the shell.
# A token flow:NAME=VALUE sets a flow variable for this row alone, with commas for spaces.
params=()
settings=()
shell=0
for token in $tokens; do
  if [[ $token == shell ]]; then
    shell=1
  elif [[ $token == flow:* ]]; then
    setting=${token#flow:}
    settings+=("${setting//,/ }")
  else
    params+=("${token/=/ }")
  fi
done

args=(-C "$FLOW_HOME" "DESIGN_CONFIG=$config" "WORK_HOME=$root/$unit" "DESIGN_NAME=$module"
  "DESIGN_NICKNAME=$unit" "CORE_UTILIZATION=$utilization" "VERILOG_TOP_PARAMS=${params[*]}"
  "${settings[@]}")
if ((shell)); then
  children=$(awk -v module="$module" '!/^#/ && NF && $2 != module { print $2 }' "$table" | sort -u | paste -sd ' ')
  args+=("SYNTH_BLACKBOXES=$children" "SYNTH_CANONICALIZE_TCL=$(dirname "$config")/shell.tcl")
fi
log=$root/$unit.log
mkdir -p "$root"
echo "pnr: $unit started, log $log"

# The flow is a make of its own, so it gets none of this make's job slots.
flow() {
  env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS make "${args[@]}" "$@" >> "$log" 2>&1
}

# one of route_slots lock files, held until released
route_lock() {
  local slot
  while true; do
    for ((slot = 1; slot <= route_slots; slot++)); do
      exec {lock}> "$root/route$slot.lock"
      if flock -n "$lock"; then
        return
      fi
      exec {lock}>&-
    done
    sleep 20
  done
}

status=0
: > "$log"
if flow grt; then
  # a large layout takes a route slot, so that few such detailed routes run at once
  stat=$root/$unit/reports/asap7/$unit/base/synth_stat.txt
  cells=$(awk '$NF == "cells" { print $1; exit }' "$stat")
  if [[ ! $cells =~ ^[0-9]+$ ]]; then
    echo "pnr: $unit: no cell count in $stat" >> "$log"
    status=1
  elif ((cells > alone_cells)); then
    echo "pnr: $unit: $cells cells, waiting for a route slot" >> "$log"
    route_lock
    flow || status=1
    flock -u "$lock"
  else
    flow || status=1
  fi
else
  status=1
fi
if ((status == 0)); then
  flow run "RUN_SCRIPT=$corners" RUN_LOG_NAME_STEM=6_corners || status=1
fi

if ((status == 0)); then
  echo "pnr: $unit finished"
else
  echo "pnr: $unit failed, see $log"
fi
exit "$status"
