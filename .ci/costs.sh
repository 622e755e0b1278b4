#!/usr/bin/env bash
# usage: .ci/costs.sh [BUILD...]
# Writes .ci/costs.txt from the CPU times that runs left in the BUILD folders (default build), the
# first folder winning where two give an item. The pool item status files of .ci/run are read first.
# Where a run has none, the case status files, the mutant .cpu files and the proof time files of
# dv/formal/run.sh are read instead. The catching case of each killed mutant row goes to .ci/catches.txt.
set -euo pipefail
folders=("${@:-build}")
for index in "${!folders[@]}"; do
  folders[$index]=$(cd "${folders[$index]}" && pwd)
done
cd "$(dirname "$0")/.."
out=.ci/costs.txt

for build in "${folders[@]}"; do
  for file in "$build"/ci/*.status; do
    [ -f "$file" ] || continue
    read -r _ _ cpu <"$file"
    echo "$(basename "$file" .status) $cpu"
  done

  for variant in ring axi; do
    for file in "$build/$variant"/logs/*@1.log.status; do
      [ -f "$file" ] || continue
      name=$(basename "$file" @1.log.status)
      read -r _ _ cpu <"$file"
      echo "case-$variant-$name $cpu"
    done
  done

  for file in "$build"/mutants*/*.cpu; do
    [ -f "$file" ] || continue
    echo "mutant-$(basename "$file" .cpu) $(cat "$file")"
  done

  # SymbiYosys counts no solver that was stopped at its time-out, so the wall time stands in
  for file in "$build"/formal/*.time; do
    [ -f "$file" ] || continue
    echo "formal-$(basename "$file" .time) $(cat "$file")"
  done
done | awk '!seen[$1]++' | sort >"$out.new"

{
  echo "# seconds of each CI item (CPU time, or wall time for a proof), written by .ci/costs.sh from a run and used only to order the pool"
  cat "$out.new"
} >"$out"
rm -f "$out.new"
echo "$(($(wc -l <"$out") - 1)) items written to $out"

# the case or unit test that caught each mutant row
catches=.ci/catches.txt
for build in "${folders[@]}"; do
  for file in "$build"/mutants/*.log; do
    [ -f "$file" ] || continue
    [ "$(cat "${file%.log}.result" 2>/dev/null)" = killed ] || continue
    name=$(sed -n -e 's/^caught by \([a-z0-9_]*\) .*/\1/p' -e 's/^FAIL full \([a-z0-9_]*\) .*/\1/p' \
      -e 's/^full \([a-z0-9_]*\) seed [0-9]* failed.*/\1/p' "$file" | head -1)
    [ -n "$name" ] && echo "$(basename "$file" .log) $name"
  done
done | awk '!seen[$1]++' | sort -n >"$catches.new"
{
  echo "# the case or unit test that caught each mutant row in the run read by .ci/costs.sh, run first by run_mutants.sh"
  cat "$catches.new"
} >"$catches"
rm -f "$catches.new"
echo "$(($(wc -l <"$catches") - 1)) mutant rows written to $catches"
