#!/usr/bin/env bash
# Apply each mutant to a copy of the tree and run the test named in its row.
# The test exits 1 when it catches the mutant, 3 when it did not build, 4 when a case crashed
# and 124 when it ran out of wall-clock time. Only exit 1 without a crash in the log is a kill.
# MUTANT_KIND=top or unit runs only the rows that use a top-level case or only those that use a
# unit testbench, and MUTANT_UNITS or MUTANT_ROWS limits the run to the named units or row ids.
# With --row ID the one row runs into build/mutants, and --report then gives the verdicts of every
# row from what those runs left there, failing a row that left none.
# A row whose case or unit test is named in .ci/catches.txt runs that one first.
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
enabled=$root/dv/mutants/enabled.txt
waived=$root/dv/mutants/waived.txt
equivalent=$root/dv/mutants/equivalent.txt
catches=$root/.ci/catches.txt
want=${MUTANT_KIND:-all}
work=$root/build/mutants
[ -z "${MUTANT_UNITS:-}${MUTANT_ROWS:-}" ] || work=${work}_run
[ "$want" = all ] || work=${work}_$want
jobs=${MUTANT_JOBS:-4}
mode=all
case ${1:-} in
  --row)
    mode=row
    row=${2:?usage: run_mutants.sh [--row ID | --report]}
    work=$root/build/mutants
    ;;
  --report)
    mode=report
    work=$root/build/mutants
    ;;
  "") ;;
  *)
    echo "usage: run_mutants.sh [--row ID | --report]"
    exit 1
    ;;
esac

[ -f "$table" ] || { echo "mutants: no table $table"; exit 1; }
[ -f "$enabled" ] || { echo "mutants: no list $enabled"; exit 1; }
# a missing tool fails the run instead of turning every row into a kill or a build failure
missing=0
for tool in python3 verilator make c++ tar timeout; do
  command -v "$tool" >/dev/null || { echo "mutants: missing tool $tool"; missing=1; }
done
python3 -c 'import galois' 2>/dev/null || { echo "mutants: missing Python package galois"; missing=1; }
[ ! -s "$equivalent" ] || command -v eqy >/dev/null || { echo "mutants: missing tool eqy"; missing=1; }
[ "$missing" -eq 0 ] || exit 1

[ "$mode" = all ] && rm -rf "$work"
[ "$mode" = row ] && rm -rf "$work/m$row" "$work/$row".*
mkdir -p "$work"

# ccache hashes paths under the root relative to the compile folder, so a copy hits the objects
# of the main build
export CCACHE_BASEDIR=${CCACHE_BASEDIR:-$root}

# The verdict does not depend on the order, because a row is caught by any of its cases. Moving
# the last catching case to the front only skips the passing cases ahead of it.
lead() {
  local id=$1 test=$2 first words rest word cut
  first=$(awk -v id="$id" '$1 == id { print $2; exit }' "$catches" 2>/dev/null)
  if [ -z "$first" ]; then
    echo "$test"
    return
  fi
  if [[ $test == *top_case.sh* ]]; then
    read -ra words <<<"$test"
    # the cases follow the script and the variant
    cut=0
    while [[ ${words[$cut]} != *top_case.sh ]]; do
      cut=$((cut + 1))
    done
    cut=$((cut + 2))
    [[ " ${words[*]:$cut} " == *" $first "* ]] || { echo "$test"; return; }
    rest=""
    for word in "${words[@]:$cut}"; do
      [ "$word" = "$first" ] || rest="$rest $word"
    done
    echo "${words[*]:0:$cut} $first$rest"
  else
    echo "UNIT_FIRST=$first $test"
  fi
}

run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test
  local copy=$work/m$id
  test=$(lead "$id" "$6")
  local start=$SECONDS
  mkdir -p "$copy"
  (cd "$root" && tar --exclude=./build --exclude=./.git -cf - .) | (cd "$copy" && tar -xf -)
  if ! python3 "$root/dv/mutants/apply.py" "$copy/$file" "$line" "$old" "$new"; then
    echo line-gone >"$work/$id.result"
    return
  fi
  (cd "$copy" && timeout "${MUTANT_TIMEOUT:-2400}" bash -c "$test" >"$work/$id.log" 2>&1)
  local code=$?
  # a crash, a hang or a stopped simulator also ends a unit testbench with exit 1, so a kill
  # needs a verdict in every log that the row names
  if [ "$code" -eq 1 ]; then
    grep -qE "$crash" "$work/$id.log" && code=4
    for log in $(grep -oE '[^ ()]*build/[^ ()]*\.log' "$work/$id.log" | sort -u); do
      [[ $log == /* ]] || log=$copy/$log
      if [ -f "$log" ] && ! grep -qE 'FAIL|%Error|[Aa]ssert' "$log"; then
        echo "no verdict in $log" >>"$work/$id.log"
        code=4
      fi
    done
  fi
  # a survivor listed as equivalent is proved again on this tree
  if [ "$code" -eq 0 ] && grep -q "^$id " "$equivalent" 2>/dev/null; then
    bash "$root/dv/mutants/prove_equiv.sh" "$id" >"$work/$id.equiv.log" 2>&1 && code=10 || code=11
  fi
  case $code in
    0) echo survived ;;
    10) echo proved ;;
    11) echo proof-failed ;;
    1) echo killed ;;
    3) echo no-build ;;
    4) echo crashed ;;
    124) echo timeout ;;
    *) echo "error, exit code $code" ;;
  esac >"$work/$id.result"
  echo "$((SECONDS - start))" >"$work/$id.seconds"
  times >"$work/$id.times"
  awk 'NR == 2 { gsub(/[ms]/, " "); printf "%.0f\n", $1 * 60 + $2 + $3 * 60 + $4 }' "$work/$id.times" >"$work/$id.cpu"
  rm -rf "$copy"
}

crash="Segmentation fault|Aborted|Bus error|Floating point exception|Illegal instruction|core dumped|terminate called|didn't converge|crashed with exit code"

# top-level rows first, because they take longest
rows=$(grep -v '^#' "$table" | tail -n +2 | awk -F'\t' '{ print ($8 ~ /top_case/ ? 0 : 1) "\t" $0 }' |
  sort -s -t$'\t' -k1,1n | cut -f2-)

ids=()
while IFS=$'\t' read -r id unit file line kind old new test; do
  [ -z "${MUTANT_ROWS:-}" ] || [[ " $MUTANT_ROWS " == *" $id "* ]] || continue
  [ "$mode" != row ] || [ "$id" = "$row" ] || continue
  if [ -n "${MUTANT_UNITS:-}" ]; then
    [[ " $MUTANT_UNITS " == *" $unit "* ]] || continue
  elif ! grep -qx "$unit" "$enabled"; then
    echo "unit $unit not enabled" >"$work/$id.result"
    ids+=("$id")
    continue
  fi
  case $want in
    top) [[ $test == *top_case.sh* ]] || continue ;;
    unit) [[ $test != *top_case.sh* ]] || continue ;;
  esac
  ids+=("$id")
  [ "$mode" = report ] && continue
  if [ "$mode" = row ]; then
    run_one "$id" "$file" "$line" "$old" "$new" "$test"
    continue
  fi
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  run_one "$id" "$file" "$line" "$old" "$new" "$test" &
done <<<"$rows"
wait

killed=0
failed=0
for id in $(printf '%s\n' "${ids[@]}" | sort -n); do
  verdict=$(cat "$work/$id.result" 2>/dev/null || echo missing)
  seconds=$(cat "$work/$id.seconds" 2>/dev/null || echo -)
  cpu=$(cat "$work/$id.cpu" 2>/dev/null || echo -)
  caught=$(grep -o '^caught by .*' "$work/$id.log" 2>/dev/null | tail -1)
  if [ "$verdict" = proved ]; then
    verdict="survived, proved equivalent: $(grep "^$id " "$equivalent" | cut -d' ' -f2-)"
    killed=$((killed + 1))
  elif [ "$verdict" = proof-failed ]; then
    verdict="survived, equivalence proof failed (log $work/$id.equiv.log)"
    failed=$((failed + 1))
  elif [ "$verdict" = survived ] && grep -q "^$id " "$waived" 2>/dev/null; then
    verdict="survived, waived: $(grep "^$id " "$waived" | cut -d' ' -f2-)"
    killed=$((killed + 1))
  elif [ "$verdict" = killed ]; then
    killed=$((killed + 1))
    [ -n "$caught" ] && verdict="killed, $caught"
  elif [ "$verdict" = line-gone ] || [ "$verdict" = no-build ]; then
    verdict="$verdict, row to be removed from the table"
    failed=$((failed + 1))
  else
    failed=$((failed + 1))
  fi
  echo "mutant $id: $verdict (${seconds} s, ${cpu} s CPU)"
done
echo "$killed passed, $failed failed"
[ ${#ids[@]} -gt 0 ] || { echo "mutants: no enabled mutant ran"; exit 1; }
[ "$failed" -eq 0 ]
