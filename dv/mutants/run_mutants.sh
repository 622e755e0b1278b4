#!/usr/bin/env bash
# Apply each mutant of an enabled unit to a copy of the tree and run the test named in its row.
# A test that exits 3 did not build, which is no kill.
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
enabled=$root/dv/mutants/enabled.txt
work=$root/build/mutants
jobs=${MUTANT_JOBS:-4}
mkdir -p "$work"
rm -f "$work"/*.result

[ -f "$table" ] || { echo "mutants: no table $table"; exit 1; }
[ -f "$enabled" ] || { echo "mutants: no list $enabled"; exit 1; }

run_one() {
  local id=$1 unit=$2 file=$3 line=$4 old=$5 new=$6 test=$7
  local copy=$work/m$id
  rm -rf "$copy"
  mkdir -p "$copy"
  (cd "$root" && tar --exclude=./build --exclude=./.git -cf - .) | (cd "$copy" && tar -xf -)
  if ! python3 - "$copy/$file" "$line" "$old" "$new" <<'PY'
import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
text = lines[number - 1]
if text.strip() != old:
    sys.exit(1)
indent = text[: len(text) - len(text.lstrip())]
lines[number - 1] = indent + new
open(path, "w").write("\n".join(lines))
PY
  then
    echo "$id $unit line-gone" >"$work/$id.result"
    return
  fi
  (cd "$copy" && timeout 900 bash -c "$test" >"$copy/test.log" 2>&1)
  local rc=$?
  local verdict
  case $rc in
    0) verdict=survived ;;
    3) verdict=no-build ;;
    124) verdict=timeout ;;
    *) verdict=killed ;;
  esac
  echo "$id $unit $verdict" >"$work/$id.result"
  [ "$verdict" = survived ] || rm -rf "$copy"
}
export -f run_one
export root work

grep -v '^#' "$table" | tail -n +2 | while IFS=$'\t' read -r id unit file line kind old new test; do
  grep -qx "$unit" "$enabled" || continue
  printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$unit" "$file" "$line" "$old" "$new" "$test"
done | xargs -0 -n 7 -P "$jobs" bash -c 'run_one "$@"' _

killed=0
failed=0
for result in "$work"/*.result; do
  [ -e "$result" ] || continue
  read -r id unit verdict <"$result"
  echo "mutant $id ($unit): $verdict"
  case $verdict in
    killed) killed=$((killed + 1)) ;;
    *) failed=$((failed + 1)) ;;
  esac
done
waived=$(grep -c . "$root/dv/mutants/waived.txt" 2>/dev/null || true)
echo "$killed passed, $failed failed"
[ $((killed + failed)) -gt 0 ] || { echo "mutants: no enabled mutant ran"; exit 1; }
[ "$failed" -eq 0 ]
