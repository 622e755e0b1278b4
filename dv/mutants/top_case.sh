#!/usr/bin/env bash
# Build one variant and run some of its listed cases: top_case.sh VARIANT CASE...
# Exits 3 when the build fails, so a mutant that does not build is not counted as caught.
set -u
cd "$(dirname "$0")/../.."
variant=$1
shift
mkdir -p build
make -s build VARIANT="$variant" JOBS=2 >build/mutant_build.log 2>&1 || exit 3
JOBS=2 bash dv/tests/run_tests.sh "$variant" 1 "$@"
