#!/usr/bin/env bash
# usage: syn/pnr.sh [flow target ...]
set -euo pipefail
cd "$(dirname "$0")/.."

export FLOW_HOME=${FLOW_HOME:-/opt/orfs/flow}
export TMPDIR=/tmp
work=$PWD/build/pnr
mkdir -p "$work"

flow() {
  make -C "$FLOW_HOME" DESIGN_CONFIG="$PWD/syn/config.mk" WORK_HOME="$work" \
    NUM_CORES="${NUM_CORES:-4}" "$@"
}

if [ $# -gt 0 ]; then
  flow "$@"
  exit
fi

flow finish
status=0
bash syn/gl_check.sh || status=1

# the flow's run target pipes through tee, so the verdict is taken from the log
flow run RUN_SCRIPT="$PWD/syn/signoff.tcl" RUN_LOG_NAME_STEM=signoff
grep -q "^sign-off checks failed: 0$" "$work/logs/asap7/dorl_ring_pnr/base/signoff.log" || status=1
exit $status
