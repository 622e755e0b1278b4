#!/usr/bin/env bash
# Prove a surviving mutant equivalent to the original with eqy: prove_equiv.sh ID TOP
set -euo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
id=$1
top=$2
row=$(grep -v '^#' "$root/dv/mutants/mutants.tsv" | awk -F'\t' -v id="$id" '$1 == id')
file=$(cut -f3 <<<"$row")
line=$(cut -f4 <<<"$row")
old=$(cut -f6 <<<"$row")
new=$(cut -f7 <<<"$row")
work=$root/build/equiv/m$id
rm -rf "$work"
mkdir -p "$work"
cp "$root/$file" "$work/gold.sv"
cp "$root/$file" "$work/gate.sv"
python3 "$root/dv/mutants/apply.py" "$work/gate.sv" "$line" "$old" "$new"
packages="$root/rtl/pkg/dorl_pkg.sv $root/rtl/ecc/dorl_ecc_tbl_pkg.sv $root/rtl/ecc/dorl_secded_pkg.sv"
for side in gold gate; do
  printf '[%s]\nread_slang -I%s/rtl/lib %s %s/%s.sv --top %s\nprep -top %s\nmemory_map\n\n' \
    "$side" "$root" "$packages" "$work" "$side" "$top" "$top"
done >"$work/m.eqy"
printf '[strategy sby]\nuse sby\ndepth 2\nengine smtbmc bitwuzla\n' >>"$work/m.eqy"
cd "$work"
eqy -f m.eqy
