#!/usr/bin/env bash
# usage: run.sh [--list | --report | TASK...], where a task is named as in build/formal (trk_order_set)
set -uo pipefail
cd "$(dirname "$0")"
out=../../build/formal
jobs=${FORMAL_JOBS:-$(nproc)}
limit=${FORMAL_TIMEOUT:-1260}
mkdir -p "$out"

run_one() {
  local sby=$1 task=$2 dir=$3 limit=$4
  local start
  start=$(date +%s)
  # sby leaves an older folder in place when it stops before clearing it
  rm -rf "$dir"
  timeout "$limit" sby -f -d "$dir" "$sby" "$task" >"$dir.log" 2>&1
  echo "$(($(date +%s) - start))" >"$dir.time"
}
export -f run_one

mode=run
case ${1:-} in
  --list | --report)
    mode=${1#--}
    shift
    ;;
esac

tasks=()
for sby in *.sby; do
  names=$(sby --dumptasks "$sby") || { echo "formal: cannot list the tasks of $sby" >&2; exit 1; }
  for task in $names; do
    tasks+=("$sby $task")
  done
done
[ ${#tasks[@]} -gt 0 ] || { echo "formal: no tasks" >&2; exit 1; }

# named tasks
if [ $# -gt 0 ]; then
  chosen=()
  for wanted in "$@"; do
    found=0
    for entry in "${tasks[@]}"; do
      read -r sby task <<<"$entry"
      [ "${sby%.sby}_$task" = "$wanted" ] && chosen+=("$entry") && found=1
    done
    [ $found -eq 1 ] || { echo "formal: no task $wanted"; exit 1; }
  done
  tasks=("${chosen[@]}")
fi

if [ "$mode" = list ]; then
  for entry in "${tasks[@]}"; do
    read -r sby task <<<"$entry"
    echo "${sby%.sby}_$task"
  done
  exit 0
fi

if [ "$mode" = run ]; then
  for entry in "${tasks[@]}"; do
    read -r sby task <<<"$entry"
    rm -f "$out/${sby%.sby}_$task.time"
  done
  printf '%s\n' "${tasks[@]}" |
    xargs -P "$jobs" -L 1 bash -c 'run_one "$0" "$1" "'"$out"'/${0%.sby}_$1" '"$limit"
fi

failed=0
for entry in "${tasks[@]}"; do
  read -r sby task <<<"$entry"
  name=${sby%.sby}_$task
  dir=$out/$name
  status=""
  # a task without its time file did not run here, whatever an older status file says
  [ -f "$dir.time" ] && status=$(awk '{print $1}' "$dir/status" 2>/dev/null)
  seconds=$(cat "$dir.time" 2>/dev/null || echo "?")
  mode=$(awk '$1 == "mode" {print $2}' "$dir/config.sby" 2>/dev/null)
  depth=$(awk '$1 == "depth" {print $2}' "$dir/config.sby" 2>/dev/null)
  reason=$(awk -v n="$name" '$1 == n {$1 = ""; sub(/^ /, ""); print}' known_failures.txt)

  # ABC's bmc3 passes as well when it stops at a resource limit, so its frame count must reach the depth
  frames=$(sed -n 's/.*No output asserted in \([0-9]*\) frames.*/\1/p' "$dir.log" 2>/dev/null | tail -n 1)
  if [[ $status == PASS && $mode == bmc && -n $frames && $frames -lt $depth ]] &&
    ! grep -qF 'reachable states are visited' "$dir.log"; then
    status="UNKNOWN after $frames of $depth frames"
  fi

  if [[ $status == PASS && $mode == prove ]]; then
    result="proved"
  elif [[ $status == PASS && $mode == bmc ]]; then
    result="bounded at depth $depth"
  elif [[ $status == PASS && $mode == cover ]]; then
    result="every cover reached within depth $depth"
  else
    result="FAILED (${status:-no status, time-out or error}, see build/formal/$name.log)"
  fi

  if [[ -n $reason ]]; then
    if [[ $result == FAILED* ]]; then
      result="KNOWN ($reason)"
    else
      result="$result, but listed as a known failure"
      failed=1
    fi
  elif [[ $result == FAILED* ]]; then
    failed=1
  fi
  printf '%-34s %s (%ss)\n' "$name" "$result" "$seconds"
done

exit $failed
