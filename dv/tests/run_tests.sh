#!/usr/bin/env bash
# usage: run_tests.sh VARIANT [SEEDS] [CASE...]
#   SEEDS is a list such as 1, 1,2,5 or 1-4. Seed k runs each case with its listed --seed plus k - 1.
#   BUILD (default build) is where VARIANT/Vdorl_top is found, JOBS (default 2) how many cases run at once.
#   CASE_TIMEOUT (default 600, and 10800 for a case marked measure) limits each case in seconds.
#   A build with coverage writes the data of each case next to its log, as CASE@SEED.dat.
#   CASE@SEED.log.status holds the exit code, the wall time and the CPU time in seconds.
#   CASE_LIST=1 prints the names of the cases that would run.
#   With CASE_REPORT=1 nothing runs, and the summary is read from the status files that single-case
#   runs left. A case without a status file fails.
set -u
cd "$(dirname "$0")/../.."

variant=${1:?usage: run_tests.sh VARIANT [SEEDS] [CASE...]}
seeds=${2:-1}
shift $(($# < 2 ? $# : 2))
only=("$@")
build=${BUILD:-build}
jobs=${JOBS:-2}
list=dv/tests/tests.txt
known_file=dv/tests/known_issues.txt
logs=$build/$variant/logs
binary=$build/$variant/Vdorl_top

report_only=${CASE_REPORT:-0}

if [ "$report_only" != 1 ] && [ "${CASE_LIST:-0}" != 1 ] && [ ! -x "$binary" ]; then
  echo "missing $binary"
  echo "0 passed, 1 failed"
  exit 1
fi
mkdir -p "$logs"

expand_seeds() {
  local part
  for part in ${1//,/ }; do
    if [[ $part == *-* ]]; then
      seq "${part%-*}" "${part#*-}"
    else
      echo "$part"
    fi
  done
}

declare -A known
if [ -f "$known_file" ]; then
  while read -r name _; do
    [[ -z $name || $name == \#* ]] && continue
    known[$name]=1
  done <"$known_file"
fi

names=()
commands=()
limits=()
while read -r name variants command; do
  [[ -z $name || $name == \#* ]] && continue
  [[ ",$variants," == *",$variant,"* ]] || continue
  [[ ",$variants," == *",measure,"* && ${#only[@]} -eq 0 ]] && continue
  if [ ${#only[@]} -gt 0 ]; then
    match=0
    for wanted in "${only[@]}"; do [ "$wanted" == "$name" ] && match=1; done
    [ $match -eq 1 ] || continue
  fi
  for seed in $(expand_seeds "$seeds"); do
    base=$(sed -n 's/.*--seed \([0-9]*\).*/\1/p' <<<"$command")
    run=$command
    [ -n "$base" ] && run=$(sed "s/--seed $base/--seed $((base + seed - 1))/" <<<"$command")
    run=${run//.\/build\//$build\/}
    run=${run//VARIANT/$variant}
    names+=("$name@$seed")
    commands+=("$run")
    if [[ ",$variants," == *",measure,"* ]]; then
      limits+=("${CASE_TIMEOUT:-10800}")
    else
      limits+=("${CASE_TIMEOUT:-600}")
    fi
  done
done <"$list"

# a named case that the list does not hold for this build cannot run
missing=0
for wanted in "${only[@]}"; do
  found=0
  for run_name in "${names[@]}"; do [ "${run_name%@*}" == "$wanted" ] && found=1; done
  if [ $found -eq 0 ]; then
    echo "FAIL   $wanted ($variant, not in $list for this build)"
    missing=$((missing + 1))
  fi
done
if [ $missing -gt 0 ]; then
  echo "0 passed, $missing failed"
  exit 1
fi

if [ "${CASE_LIST:-0}" = 1 ]; then
  printf '%s\n' "${names[@]}"
  exit 0
fi

run_one() {
  local index=$1
  local log="$logs/${names[$index]}.log"
  local start=$SECONDS
  rm -f "$logs/${names[$index]}.dat"
  DORL_COVERAGE_FILE="$logs/${names[$index]}.dat" timeout "${limits[$index]}" bash -c "${commands[$index]}" >"$log" 2>&1
  local code=$?
  times >"$log.times"
  local cpu
  cpu=$(awk 'END { gsub(/[ms]/, " "); printf "%.0f", $1 * 60 + $2 + $3 * 60 + $4 }' "$log.times")
  rm -f "$log.times"
  echo "$code $((SECONDS - start)) $cpu" >"$log.status"
}

# longest cases of the previous run start first
order=$(for index in "${!names[@]}"; do
  previous=0
  [ -f "$logs/${names[$index]}.log.status" ] && read -r _ previous _ <"$logs/${names[$index]}.log.status"
  echo "${previous:-0} $index"
done | sort -rn | cut -d' ' -f2)

[ "$report_only" = 1 ] && order=""

running=0
for index in $order; do
  run_one "$index" &
  running=$((running + 1))
  if [ $running -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
done
wait

passed=0
failed=0
for index in "${!names[@]}"; do
  entry=${names[$index]}
  name=${entry%@*}
  log="$logs/$entry.log"
  code=missing seconds=- cpu=-
  [ -f "$log.status" ] && read -r code seconds cpu <"$log.status"
  summary=$(grep -E '^(PASS|FAIL) ' "$log" 2>/dev/null | tail -1)
  [ -z "$summary" ] && summary="no summary line, exit code $code"
  [ "$code" = missing ] && summary="did not run"
  listed=${known[$name]:-${known[$name:$variant]:-}}
  if [ "$code" = 0 ] && [[ $summary == PASS* ]]; then
    passed=$((passed + 1))
    if [ -n "$listed" ]; then
      echo "PASS   $entry ($variant, ${seconds} s, ${cpu:-?} s CPU) listed in known_issues.txt, remove it"
    else
      echo "PASS   $entry ($variant, ${seconds} s, ${cpu:-?} s CPU)"
    fi
  elif [ -n "$listed" ] && [ "$code" != missing ]; then
    echo "KNOWN  $entry ($variant, ${seconds} s, ${cpu:-?} s CPU) $summary"
  else
    failed=$((failed + 1))
    echo "FAIL   $entry ($variant, ${seconds} s, ${cpu:-?} s CPU) $summary, log $log"
  fi
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
