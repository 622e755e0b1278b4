#!/usr/bin/env bash
# usage: syn/pnr.sh [BLOCK|all] [flow target]
set -euo pipefail
cd "$(dirname "$0")/.."

export FLOW_HOME=${FLOW_HOME:-/opt/orfs/flow}
export TMPDIR=/tmp
work=$PWD/build/pnr
block=${1:-all}
stage=${2:-floorplan}
cell_limit=60000
mkdir -p "$work"

blocks=$(sed -n 's/^block\.\(dorl_[a-z_]*\) .*/\1/p' syn/config.mk)
if [ "$block" != all ]; then
  grep -qx "$block" <<<"$blocks" || { echo "pnr: unknown block $block"; exit 1; }
  blocks=$block
fi

flow() {
  local name=$1
  shift
  make -C "$FLOW_HOME" DESIGN_CONFIG="$PWD/syn/config.mk" WORK_HOME="$work" BLOCK="$name" \
    NUM_CORES="${NUM_CORES:-4}" "$@"
}

status=0
for name in $blocks; do
  nickname=$(sed -n "s/^block\.$name := \([a-z_]*\).*/\1/p" syn/config.mk)
  log=$work/$name.log
  echo "$name: $stage (log $log)"
  if ! flow "$name" "$stage" >"$log" 2>&1; then
    echo "$name: flow stopped with an error"
    tail -5 "$log"
    status=1
    continue
  fi

  # cell count of the flow's own synthesis
  stat=$work/reports/asap7/$nickname/base/synth_stat.txt
  cells=$(awk '/^ +[0-9]+ +[0-9.Ee+-]+ +cells$/ { print $1; exit } /Number of cells:/ { print $NF; exit }' "$stat")
  if [ -z "$cells" ]; then
    echo "$name: no cell count in $stat"
    status=1
  elif [ "$cells" -gt "$cell_limit" ]; then
    echo "$name: $cells cells, over the $cell_limit-cell limit"
    status=1
  else
    echo "$name: $cells cells"
  fi

  if [ "$stage" = finish ]; then
    # the flow's run target pipes through tee, so its exit status is not the script's
    flow "$name" run RUN_SCRIPT="$PWD/syn/signoff.tcl" RUN_LOG_NAME_STEM=signoff >>"$log" 2>&1 || true
    python3 syn/pnr_report.py "$work" "$name" | tee "$work/$name.report" || status=1
  fi
done

if [ "$stage" = finish ] && [ "$block" = all ]; then
  bash syn/gl_check.sh || status=1
fi
exit $status
