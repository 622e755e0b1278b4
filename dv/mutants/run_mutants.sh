#!/usr/bin/env bash
# Apply each mutant of an enabled unit to a copy of the tree and run the test named in its row.
# A test that exits 3 did not build, which is no kill.
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
enabled=$root/dv/mutants/enabled.txt
waived=$root/dv/mutants/waived.txt
equivalent=$root/dv/mutants/equivalent.txt
work=$root/build/mutants${MUTANT_UNITS:+_run}
jobs=${MUTANT_JOBS:-4}

[ -f "$table" ] || { echo "mutants: no table $table"; exit 1; }
[ -f "$enabled" ] || { echo "mutants: no list $enabled"; exit 1; }
rm -rf "$work"
mkdir -p "$work"

run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local copy=$work/m$id
  mkdir -p "$copy"
  (cd "$root" && tar --exclude=./build --exclude=./.git -cf - .) | (cd "$copy" && tar -xf -)
  if ! python3 "$root/dv/mutants/apply.py" "$copy/$file" "$line" "$old" "$new"; then
    echo line-gone >"$work/$id.result"
    return
  fi
  (cd "$copy" && timeout 1200 bash -c "$test" >"$work/$id.log" 2>&1)
  case $? in
    0) echo survived >"$work/$id.result" ;;
    3) echo no-build >"$work/$id.result" ;;
    124) echo timeout >"$work/$id.result" ;;
    *) echo killed >"$work/$id.result" ;;
  esac
  rm -rf "$copy"
}

ids=()
while IFS=$'\t' read -r id unit file line kind old new test; do
  if [ -n "${MUTANT_UNITS:-}" ]; then
    [[ " $MUTANT_UNITS " == *" $unit "* ]] || continue
  else
    grep -qx "$unit" "$enabled" || continue
  fi
  ids+=("$id")
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  run_one "$id" "$file" "$line" "$old" "$new" "$test" &
done < <(grep -v '^#' "$table" | tail -n +2)
wait

killed=0
failed=0
for id in "${ids[@]}"; do
  verdict=$(cat "$work/$id.result" 2>/dev/null || echo missing)
  if [ "$verdict" = survived ] && grep -q "^$id " "$equivalent" 2>/dev/null; then
    verdict="survived, proved equivalent: $(grep "^$id " "$equivalent" | cut -d' ' -f2-)"
    killed=$((killed + 1))
  elif [ "$verdict" = survived ] && grep -q "^$id " "$waived" 2>/dev/null; then
    verdict="survived, waived: $(grep "^$id " "$waived" | cut -d' ' -f2-)"
    killed=$((killed + 1))
  elif [ "$verdict" = killed ]; then
    killed=$((killed + 1))
  elif [ "$verdict" = line-gone ] || [ "$verdict" = no-build ]; then
    verdict="$verdict, row to be removed from the table"
  else
    failed=$((failed + 1))
  fi
  echo "mutant $id: $verdict"
done
echo "$killed passed, $failed failed"
[ ${#ids[@]} -gt 0 ] || { echo "mutants: no enabled mutant ran"; exit 1; }
[ "$failed" -eq 0 ]
