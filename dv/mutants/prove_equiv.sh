#!/usr/bin/env bash
# Prove a surviving mutant equivalent to the original with eqy: prove_equiv.sh ID [TOP]
# TOP defaults to the module named like the row's file.
set -euo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
id=$1
row=$(grep -v '^#' "$root/dv/mutants/mutants.tsv" | awk -F'\t' -v id="$id" '$1 == id')
[ -n "$row" ] || { echo "prove_equiv: no row $id"; exit 1; }
file=$(cut -f3 <<<"$row")
line=$(cut -f4 <<<"$row")
old=$(cut -f6 <<<"$row")
new=$(cut -f7 <<<"$row")
top=${2:-$(basename "$file" .sv)}
work=$root/build/equiv/m$id
rm -rf "$work"
mkdir -p "$work"
cp "$root/$file" "$work/gold.sv"
cp "$root/$file" "$work/gate.sv"
python3 "$root/dv/mutants/apply.py" "$work/gate.sv" "$line" "$old" "$new"
list=rtl/ring.f
grep -qx "$file" "$root/rtl/ring.f" "$root/rtl/core.f" || list=rtl/axi.f
sources=$(cd "$root" && awk '/^-f /{while ((getline line < $2) > 0) print line; next} {print}' $list |
  grep -vx "$file" | sed "s|^|$root/|")
for side in gold gate; do
  printf '[%s]\nread_slang -I%s/rtl/lib %s %s/%s.sv --top %s\nprep -flatten -top %s\nmemory_map\n\n' \
    "$side" "$root" "$(echo $sources)" "$work" "$side" "$top" "$top"
done >"$work/m.eqy"
printf '[strategy sat]\nuse sat\ndepth 5\n\n[strategy sby]\nuse sby\ndepth 2\nengine smtbmc bitwuzla\n' >>"$work/m.eqy"
cd "$work"
eqy -j "${EQY_JOBS:-2}" -f m.eqy
