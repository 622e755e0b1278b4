#!/usr/bin/env bash
# Build one variant and run some of its listed cases: top_case.sh VARIANT CASE...
# Cases run one at a time and the run stops at the first failing case.
# Exits 3 when the build fails, 124 when a case runs out of wall-clock time and 2 when a case is
# not listed for the variant or is a known issue, so none of these is counted as a kill. The
# testbench's own cycle watchdog fails a case like any other check.
set -u
cd "$(dirname "$0")/../.."
variant=$1
shift
mkdir -p build
make -s build VARIANT="$variant" JOBS=2 >build/mutant_build.log 2>&1 || exit 3
for name in "$@"; do
  if JOBS=1 bash dv/tests/run_tests.sh "$variant" 1 "$name" >build/mutant_case.log 2>&1; then
    cat build/mutant_case.log
    grep -q "^1 passed, 0 failed$" build/mutant_case.log || { echo "$name is not a passing case of $variant"; exit 2; }
    continue
  fi
  cat build/mutant_case.log
  read -r code _ <"build/$variant/logs/$name@1.log.status" || exit 2
  [ "$code" -eq 124 ] && exit 124
  exit 1
done
exit 0
