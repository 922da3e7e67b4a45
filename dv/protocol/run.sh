#!/usr/bin/env bash
set -u
cd "$(dirname "$0")/../.."
out=build/protocol
mkdir -p "$out"
limit=300
status=0

command -v rumur > /dev/null || { echo "model: rumur is not installed"; exit 1; }

# check one model source; expect is pass or fail
check() {
  local name=$1 source=$2 expect=$3 threads=${4:-0}
  rumur --quiet --colour off --threads "$threads" --output "$out/$name.c" "$source" || { echo "$name: rumur failed"; status=1; return; }
  cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread || { echo "$name: compile failed"; status=1; return; }

  local start end code
  start=$(date +%s)
  timeout "$limit" "$out/$name" > "$out/$name.log" 2>&1
  code=$?
  end=$(date +%s)

  local states
  states=$(grep -o '[0-9]* states, [0-9]* rules fired' "$out/$name.log" | tail -1)
  local result=fail
  if [ "$code" -eq 124 ]; then
    result=timeout
  elif [ "$code" -eq 0 ] && grep -q 'No error found' "$out/$name.log"; then
    result=pass
  fi
  printf '%-24s %-8s %-40s %ss\n' "$name" "$result" "$states" "$((end - start))"

  if [ "$result" != "$expect" ]; then
    [ "$result" = fail ] && grep -m1 -A1 'error trace for the error' "$out/$name.log"
    echo "$name: expected $expect"
    status=1
  fi
}

# variant with one review fix switched off, which must give a counterexample
# one thread keeps the trace the same from run to run
variant() {
  local model=$1 constant=$2 name=$3
  sed "s/^  $constant : true;/  $constant : false;/" "dv/protocol/$model.m" > "$out/$name.m"
  grep -q "^  $constant : false;" "$out/$name.m" || { echo "$name: no constant $constant"; status=1; return; }
  check "$name" "$out/$name.m" fail 1
}

for model in bic_page_msg bic_page_pipe; do
  check "$model" "dv/protocol/$model.m" pass
  variant "$model" DEMOTION_READ_HOLD "${model}_no_hold"
  variant "$model" STAGE3_SLOT_COMPARE "${model}_no_recheck"
done

exit $status
