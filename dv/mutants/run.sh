#!/usr/bin/env bash
# Applies each mutant of the table to a copy of the tree and runs its catching test.
# usage: run.sh [UNIT...]   (no argument: every row of the table)
set -uo pipefail
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
work=$(realpath -m "${BUILD:-build}")/mutants
parallel=${MUTANT_JOBS:-4}
want=" $* "
[ "$want" = "  " ] && rm -rf "$work"
mkdir -p "$work"

run_one() {
  local id=$1 unit=$2 file=$3 line=$4 new=$5 test=$6 old=$7
  local dir=$work/$id log
  rm -rf "$dir"; mkdir -p "$dir"
  cp -r Makefile rtl dv "$dir"/
  [ -d syn ] && cp -r syn "$dir"/
  if [ "$(sed -n "${line}p" "$file")" != "$old" ]; then
    echo "$id $unit: line gone ($file:$line)" > "$dir/verdict"; return
  fi
  awk -v n="$line" -v text="$new" 'BEGIN { gsub(/\\\\/, "\\", text) } NR == n { print text; next } { print }' "$file" > "$dir/$file"
  log=$dir/run.log
  timeout 1800 make -C "$dir" BUILD=build JOBS=2 "$test" > "$log" 2>&1
  local rc=$?
  local verdict
  if [ $rc -eq 124 ]; then
    verdict="SURVIVED (wall-clock time-out is no kill)"
  elif [ $rc -ne 0 ] && grep -Eq '([1-9][0-9]* failed|[1-9][0-9]* failures|FAIL|MISMATCH|WATCHDOG|watchdog|Assertion failed|mismatch)' "$log"; then
    verdict="killed by $test"
  elif [ $rc -ne 0 ] && grep -q '^%Error' "$log"; then
    verdict="does not build"
  elif [ $rc -ne 0 ]; then
    verdict="SURVIVED (test failed without a reported check)"
  else
    verdict="SURVIVED"
  fi
  echo "$id $unit: $verdict" > "$dir/verdict"
}
export -f run_one
export work table

tail -n +2 "$table" | while IFS=$'\t' read -r id unit file line kind op old new test; do
  [ "$want" = "  " ] || [[ "$want" == *" $unit "* ]] || continue
  printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$unit" "$file" "$line" "$new" "$test" "$old"
done | xargs -0 -n 7 -P "$parallel" bash -c 'run_one "$@"' _

killed=0 survived=0 waived=0 other=0
for v in "$work"/*/verdict; do
  [ -f "$v" ] || continue
  id=$(basename "$(dirname "$v")")
  [ "$want" = "  " ] || grep -q -- "$(printf '^%s\t' "$id")" <(tail -n +2 "$table" | awk -F'\t' -v w="$want" 'index(w, " " $2 " ")') || continue
  cat "$v"
  case $(cat "$v") in
    *killed*) killed=$((killed + 1)) ;;
    *SURVIVED*)
      if grep -q "^$id"$'\t' dv/mutants/waivers.tsv; then
        echo "  waived: $(grep "^$id"$'\t' dv/mutants/waivers.tsv | cut -f2)"; waived=$((waived + 1))
      else
        survived=$((survived + 1))
      fi ;;
    *) other=$((other + 1)) ;;
  esac
done
echo "mutants: $killed killed, $survived survived, $waived waived, $other not run"
[ $((killed + survived + waived)) -gt 0 ] && [ $survived -eq 0 ] && [ $waived -le 2 ] && [ $other -eq 0 ]
