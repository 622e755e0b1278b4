#!/usr/bin/env bash
# usage: .ci/costs.sh [BUILD]
# Writes .ci/costs.txt from the CPU times that a run left in BUILD (default build). The pool item
# status files of .ci/run are read first. Where a run has none, the case status files, the mutant
# .cpu files and the SymbiYosys logs are read instead.
set -euo pipefail
cd "$(dirname "$0")/.."
build=${1:-build}
out=.ci/costs.txt

{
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

  for file in "$build"/formal/*/logfile.txt; do
    [ -f "$file" ] || continue
    cpu=$(sed -n 's/.*Elapsed process time.*(\([0-9]*\)).*/\1/p' "$file" | tail -1)
    [ -n "$cpu" ] && echo "formal-$(basename "$(dirname "$file")") $cpu"
  done
} | awk '!seen[$1]++' | sort >"$out.new"

{
  echo "# CPU seconds of each CI item, written by .ci/costs.sh from a run and used only to order the pool"
  cat "$out.new"
} >"$out"
rm -f "$out.new"
echo "$(($(wc -l <"$out") - 1)) items written to $out"
