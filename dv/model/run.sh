#!/usr/bin/env bash
set -euo pipefail

if [ $# -lt 3 ]; then
  echo "usage: run.sh MODEL NAME EXPECT [CONSTANT=VALUE ...]" >&2
  exit 2
fi

model=$1
name=$2
expect=$3
shift 3

build=${RUMUR_BUILD:-build/model}
deadlock=${RUMUR_DEADLOCK:-stuttering}
symmetry=${RUMUR_SYMMETRY:-heuristic}
limit=${RUMUR_TIME_LIMIT:-300}
memory=${RUMUR_MEMORY_MB:-2048}
mkdir -p "$build"

if ! command -v rumur > /dev/null; then
  echo "$name: rumur not found (Debian package rumur)" >&2
  exit 1
fi

source_file=$build/$name.m
cp "$model" "$source_file"
for setting in "$@"; do
  constant=${setting%%=*}
  value=${setting#*=}
  if ! grep -q "^  $constant: .*;" "$source_file"; then
    echo "$name: no constant $constant in $model" >&2
    exit 1
  fi
  sed -i "s/^  $constant: .*;/  $constant: $value;/" "$source_file"
done

rumur --quiet --threads 2 --deadlock-detection "$deadlock" \
  --symmetry-reduction "$symmetry" \
  --output "$build/$name.c" "$source_file"
cc -O2 -mcx16 -pthread -o "$build/$name" "$build/$name.c"

log=$build/$name.log
start=$(date +%s)
status=0
# the address space limit keeps a checker from crowding out other jobs on the machine
( ulimit -v $(( memory * 1024 )) && exec timeout "$limit" "$build/$name" ) > "$log" 2>&1 || status=$?
seconds=$(( $(date +%s) - start ))
states=$(grep -Eo '^[[:space:]]*[0-9]+ states' "$log" | tail -n 1 | tr -dc '0-9' || true)
summary="$name: ${states:-?} states, ${seconds} s"

# exit status 124 is the time limit, which fails whatever was expected
if [ "$status" -eq 124 ]; then
  echo "$summary, FAIL (time limit of $limit s)"
  exit 1
fi

# a checker that ran out of memory or crashed ends without its summary
if ! grep -q "State Space Explored" "$log"; then
  echo "$summary, FAIL (stopped with status $status under a $memory MiB limit, see $log)"
  exit 1
fi

if [ "$expect" = pass ]; then
  if [ "$status" -eq 0 ] && grep -q "No error found" "$log"; then
    echo "$summary, pass"
    exit 0
  fi
  echo "$summary, FAIL (see $log)"
  exit 1
fi

# a cover that is expected to stay unreached must not hide another error
if [ "${expect#cover }" != "$expect" ] \
   && { grep -q "error trace" "$log" || [ "$(grep -c ' not hit$' "$log")" -ne 1 ]; }; then
  echo "$summary, FAIL (an error other than \"$expect\", see $log)"
  exit 1
fi

if [ "$status" -ne 0 ] && grep -qF -- "$expect" "$log"; then
  echo "$summary, counterexample as expected ($expect)"
  exit 0
fi
echo "$summary, FAIL (expected a counterexample containing \"$expect\", see $log)"
exit 1
