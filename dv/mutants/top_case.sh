#!/usr/bin/env bash
# Build one variant and run some of its listed cases: top_case.sh VARIANT CASE...
# Cases run one at a time, cheapest catching case first, and the run stops at the first failing case.
# Exits 1 only when a case ends with its own FAIL summary. A failed build exits 3, a case out of
# wall-clock time 124, a case that is not listed for the variant or is a known issue 2, and a case
# that crashed or stopped without its summary 4, so none of these is counted as a kill.
set -u
cd "$(dirname "$0")/../.."
variant=$1
shift
mkdir -p build
make -s build VARIANT="$variant" JOBS="${MUTANT_BUILD_JOBS:-2}" >build/mutant_build.log 2>&1 || {
  tail -20 build/mutant_build.log
  exit 3
}

# a fault can keep a case running to its cycle watchdog, which takes far longer than a pass
export CASE_TIMEOUT=$((2 * ${CASE_TIMEOUT:-600}))

for name in "$@"; do
  start=$SECONDS
  if JOBS=1 bash dv/tests/run_tests.sh "$variant" 1 "$name" >build/mutant_case.log 2>&1; then
    cat build/mutant_case.log
    grep -q "^1 passed, 0 failed$" build/mutant_case.log || { echo "$name is not a passing case of $variant"; exit 2; }
    continue
  fi
  cat build/mutant_case.log
  log=build/$variant/logs/$name@1.log
  read -r code _ <"$log.status" || exit 2
  [ "$code" -eq 124 ] && exit 124
  summary=$(grep -E '^(PASS|FAIL) ' "$log" | tail -1)
  if [ "$code" -eq 1 ] && [[ $summary == FAIL* ]]; then
    echo "caught by $name in $((SECONDS - start)) s"
    exit 1
  fi
  echo "$name crashed with exit code $code and summary '${summary:-none}'"
  tail -20 "$log"
  exit 4
done
exit 0
