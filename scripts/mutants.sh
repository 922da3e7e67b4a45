#!/usr/bin/env bash
# Planted faults for the testbench. Every row of dv/mutants/mutants.tsv is a deliberate
# test bug: one RTL line with one operator changed. A mutant is applied to a copy of the
# tree in build/mutants/, never to the product, and run against the test in its row.
#
#   scripts/mutants.sh draw SEED CONTROL DATA UNIT...
#                                   append CONTROL control and DATA data rows per unit
#   scripts/mutants.sh run [ID...]               run the rows of the enabled units
#   scripts/mutants.sh relocate REV              follow rows whose line moved since REV
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
table=$root/dv/mutants/mutants.tsv
enabled=$root/dv/mutants/enabled_units.txt
work=$root/build/mutants

# Each top-level run gets 1,200 s of wall clock instead of the 240 s of dv/Makefile. The tests
# of the rows simulate at 9,000 to 10,600 cycles per second alone on a loaded machine (the
# slowest, demote_cap_rate, runs 115,324 cycles in 11 s), so a run that goes on to the
# testbench's 4,000,000-cycle limit takes up to about 450 s, and four copies beside coverage
# on 8 cores can be more than twice as slow.
test_timeout=1200

# fixed operator list, old@new; the first one found on the drawn line is applied
operators=(
  ' == @ != '
  ' != @ == '
  ' && @ || '
  ' || @ && '
  ' & @ | '
  ' | @ & '
  ' < @ >= '
  ' > @ <= '
  ' >= @ < '
  ' + 1@ - 1'
  ' - 1@ + 1'
  " = 1'b1;@ = 1'b0;"
  " = 1'b0;@ = 1'b1;"
  '(!@('
  '= !@= '
  ' = ~@ = '
)

control_re='valid|ready|state|phase|busy|done|park|grant|pend|pin|_ok|full|empty|last|wake|drain|quiet|claim|hold|token|credit|issued|blocked'

candidates() {
  local unit=$1 file
  for file in "$root"/rtl/"$unit"/*.sv; do
    awk -v f="${file#"$root"/}" -v u="$unit" '
      /`ifndef SYNTHESIS/ { skip = 1; next }
      skip && /`endif/ { skip = 0; next }
      skip { next }
      /^[[:space:]]*\/[\/*]/ { next }
      /^[[:space:]]*(input|output|logic|localparam|parameter|typedef|import|module|endmodule|function|endfunction)/ { next }
      /\$display|\$error|\$fatal/ { next }
      { sub(/[[:space:]]+$/, ""); print u "\t" f "\t" NR "\t" $0 }
    ' "$file"
  done
}

pick_operator() {
  local text=$1 op old
  for op in "${operators[@]}"; do
    old=${op%%@*}
    if [[ $text == *"$old"* ]]; then
      printf '%s\t%s\n' "$old" "${op#*@}"
      return 0
    fi
  done
  return 1
}

default_test() {
  case $1 in
    */bic_host_pipe.sv | */bic_hazard_*.sv) echo "unit:hazard" ;;
    rtl/meta/*) echo "unit:meta_cache" ;;
    rtl/lz4dec/*) echo "unit:lz4_dec" ;;
    rtl/lz4enc/*) echo "unit:lz4_enc" ;;
    rtl/policy/*) echo "unit:policy" ;;
    */bic_mig_copy*.sv) echo "unit:mig_copy" ;;
    rtl/csr/*) echo "top:regs_access" ;;
    rtl/alloc/*) echo "top:zero_page" ;;
    rtl/migrate/*) echo "top:mig_race" ;;
    *) echo "top:hot_random" ;;
  esac
}

draw() {
  local seed=$1 control_count=$2 data_count=$3
  shift 3
  mkdir -p "$(dirname "$table")" "$work"
  if [[ ! -f $table ]]; then
    printf '# deliberate test bugs: each row is applied to a copy of the tree, never to the product\n' >"$table"
    printf 'id\tunit\tkind\tfile\tline\told\tnew\ttest\n' >>"$table"
  fi
  local next=$(($(grep -o '^M[0-9]*' "$table" | tr -d M | sort -n | tail -n 1 | sed 's/^0*//') + 1))
  local unit kind want file line text pair
  for unit in "$@"; do
    candidates "$unit" >"$work/pool.tsv"
    for kind in control data; do
      want=$control_count
      [[ $kind == data ]] && want=$data_count
      if [[ $kind == control ]]; then
        grep -E "$control_re" "$work/pool.tsv" || true
      else
        grep -vE "$control_re" "$work/pool.tsv" || true
      fi | shuf --random-source=<(yes "$seed") >"$work/$kind.tsv"
      while ((want > 0)) && IFS=$'\t' read -r _ file line text; do
        pair=$(pick_operator "$text") || continue
        if cut -f4,5 "$table" | grep -qx "$file"$'\t'"$line"; then
          continue
        fi
        printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next" "$unit" "$kind" "$file" "$line" \
          "$pair" "$(default_test "$file")" >>"$table"
        next=$((next + 1))
        want=$((want - 1))
      done <"$work/$kind.tsv"
    done
  done
}

apply_one() {
  local copy=$1 file=$2 line=$3 old=$4 new=$5
  local target=$copy/$file
  local text
  text=$(sed -n "${line}p" "$target")
  [[ $text == *"$old"* ]] || return 1
  OLD=$old NEW=$new LINE=$line perl -i -pe \
    'if ($. == $ENV{LINE}) { my $o = quotemeta($ENV{OLD}); s/$o/$ENV{NEW}/ }' "$target"
}

# a build failure is reported apart from a test failure, because it is no kill
build_test() {
  local copy=$1 test=$2 log=$3
  case $test in
    unit:*) make -C "$copy/dv/unit/${test#unit:}" build >"$log" 2>&1 ;;
    top:*) make -C "$copy/dv" build >"$log" 2>&1 ;;
    *) return 1 ;;
  esac
}

run_test() {
  local copy=$1 test=$2 log=$3
  case $test in
    unit:*) make -C "$copy/dv/unit/${test#unit:}" test >>"$log" 2>&1 ;;
    top:*) make -C "$copy/dv" run TEST="${test#top:}" SEED=1 TEST_TIMEOUT="$test_timeout" >>"$log" 2>&1 ;;
  esac
}

# A failed top-level run is a kill only when the testbench decided it, by a check, its cycle
# watchdog or an assertion. A run stopped by the wall-clock limit, or one that ended without a
# RESULT line, decided nothing.
failed_status() {
  local copy=$1 test=$2 sim_log
  [[ $test == top:* ]] || { echo killed; return; }
  sim_log=$copy/build/dv/logs/${test#top:}.1.log
  if grep -q '^exit status 124$' "$sim_log" 2>/dev/null; then
    echo "timed out"
  elif grep -qE '^RESULT FAIL |%Error: .*Assertion failed in ' "$sim_log" 2>/dev/null; then
    echo killed
  else
    echo "timed out"
  fi
}

one() {
  local id=$1 row unit kind file line old new test copy status
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  IFS=$'\t' read -r _ unit kind file line old new test <<<"$row"
  copy=$work/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r "$root/rtl" "$root/dv" "$root/sw" "$root/Makefile" "$copy/"
  if ! apply_one "$copy" "$file" "$line" "$old" "$new"; then
    status="line gone"
  elif ! build_test "$copy" "$test" "$copy/run.log"; then
    status="build error"
  elif run_test "$copy" "$test" "$copy/run.log"; then
    status=survived
  else
    status=$(failed_status "$copy" "$test")
  fi
  printf '%s\t%s\t%s\n' "$id" "$test" "$status" >"$work/$id.result"
  printf '%s\t%s\t%s\n' "$id" "$test" "$status"
}

run() {
  mkdir -p "$work"
  local ids
  if (($# > 0)); then
    ids="$*"
  else
    ids=$(awk -F'\t' 'NR == FNR { on[$1] = 1; next } /^M/ && on[$2] { print $1 }' \
      "$enabled" "$table")
  fi
  [[ -n $ids ]] || { echo "mutants: no rows to run"; return 1; }
  printf '%s\n' $ids | xargs -P "${MUTANT_JOBS:-4}" -I{} "$0" one {}
  # waived rows have a reason, and known survivors are listed as known issues
  local survivors=0 listed=0 killed=0 survived=0 timed_out=0 waived=0 id result
  for id in $ids; do
    result=$(cut -f3 "$work/$id.result" 2>/dev/null || echo "no result")
    case $result in
      killed) killed=$((killed + 1)) ;;
      survived) survived=$((survived + 1)) ;;
      "timed out") timed_out=$((timed_out + 1)) ;;
    esac
    [[ $result == killed ]] && continue
    if grep -q "^$id[[:space:]]" "$root/dv/mutants/waived.txt" 2>/dev/null; then
      echo "mutant $id $result, waived"
      waived=$((waived + 1))
    elif [[ $result == survived || $result == "timed out" ]] &&
      grep -q "^$id[[:space:]]" "$root/dv/mutants/survivors.txt" 2>/dev/null; then
      echo "mutant $id $result, a listed known issue"
      listed=$((listed + 1))
    else
      echo "mutant $id $result"
      survivors=$((survivors + 1))
    fi
  done
  echo "mutants: $(wc -w <<<"$ids") run, $killed killed, $survived survived, $timed_out timed out" \
    "(limit ${test_timeout} s), $waived waived, $listed known survivors, $survivors unexpected"
  ((survivors == 0))
}

# A row follows its line when a file is split or edited: the drawn line is looked up as it
# was at REV, and a row whose line no longer exists exactly once leaves the table.
relocate() {
  local rev=$1 id unit kind file line old new test text hits count
  local out=$work/relocated.tsv
  mkdir -p "$work"
  grep -v '^M' "$table" >"$out"
  while IFS=$'\t' read -r id unit kind file line old new test; do
    text=$(git -C "$root" show "$rev:$file" 2>/dev/null | sed -n "${line}p" | sed 's/[[:space:]]*$//')
    if [[ -f $root/$file ]] && [[ $(sed -n "${line}p" "$root/$file" | sed 's/[[:space:]]*$//') == "$text" ]]; then
      printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$kind" "$file" "$line" "$old" "$new" "$test" >>"$out"
      continue
    fi
    hits=$(cd "$root" && grep -rnxF --include='*.sv' -e "$text" rtl | sed 's/:[^:]*$//' || true)
    count=$(grep -c . <<<"$hits" || true)
    if [[ -n $text && $count -eq 1 ]]; then
      printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$kind" "${hits%%:*}" "${hits##*:}" "$old" \
        "$new" "$test" >>"$out"
      echo "mutant $id moved to ${hits}"
    else
      echo "mutant $id leaves the table: its line is gone ($count matches)"
    fi
  done < <(grep '^M' "$table")
  cp "$out" "$table"
}

"$@"
