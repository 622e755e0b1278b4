#!/usr/bin/env bash
# Build one variant and run some of its listed cases: top_case.sh VARIANT CASE...
# Cases run one at a time and the run stops at the first failing case.
# Exits 3 when the build fails and 124 when a case runs out of wall-clock time, so neither is
# counted as a kill. The testbench's own cycle watchdog fails a case like any other check.
set -u
cd "$(dirname "$0")/../.."
variant=$1
shift
mkdir -p build
make -s build VARIANT="$variant" JOBS=2 >build/mutant_build.log 2>&1 || exit 3
for name in "$@"; do
  JOBS=1 bash dv/tests/run_tests.sh "$variant" 1 "$name" && continue
  read -r code _ <"build/$variant/logs/$name@1.log.status"
  [ "$code" -eq 124 ] && exit 124
  exit 1
done
exit 0
