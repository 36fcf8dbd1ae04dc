#!/usr/bin/env bash
# Applies each mutant of the table to a copy of the tree and runs its catching test.
# usage: run.sh [UNIT|ID...]   (no argument: every row of the table)
set -uo pipefail
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
work=$(realpath -m "${BUILD:-build}")/mutants
parallel=${MUTANT_JOBS:-4}
model_jobs=${MUTANT_MODEL_JOBS:-2}
want=" $* "
[ "$want" = "  " ] && rm -rf "$work"
mkdir -p "$work"

# The reference model library does not change with the RTL, so every copy starts
# from the one already built. Copies keep their times, so make finds it current.
model=$(realpath -m "${BUILD:-build}")/model
lanes=$(realpath -m "${BUILD:-build}")

# The test column is a make target, optionally followed by variable settings
# (test-top-named TOP_TESTS=registers,statistics)
run_one() {
  local id=$1 unit=$2 file=$3 line=$4 new=$5 test=$6 old=$7
  local dir=$work/$id target=${6%% *} at=$4 start=$SECONDS
  local -a args
  read -r -a args <<<"$test"
  rm -rf "$dir"; mkdir -p "$dir"
  cp -a Makefile rtl dv "$dir"/
  [ -d syn ] && cp -a syn "$dir"/
  if [ -f "$model/libbgnmodel.a" ]; then
    mkdir -p "$dir/build" && cp -a "$model" "$dir/build/"
  fi
  # So do the lane libraries, which make rebuilds when the mutant touches their sources.
  # Only the library and its stub are copied, because the rest of a lane folder (mostly
  # precompiled headers) is some 140 MB that no build of the copy reads.
  for lane in "$lanes"/lane-*; do
    [ -d "$lane" ] || continue
    mkdir -p "$dir/build/${lane##*/}"
    cp -a "$lane"/lib*.a "$lane"/*.sv "$dir/build/${lane##*/}/"
  done

  # LOCATE THE LINE
  # A line moved by later edits is followed only when its text occurs exactly once.
  # A line that was only indented anew (moved into a generate block) is followed by
  # its text without the leading blanks, and the fault takes the new indentation.
  if [ "$(sed -n "${line}p" "$file")" != "$old" ]; then
    local hits
    hits=$(grep -nxF -- "$old" "$file" | cut -d: -f1)
    if [ -z "$hits" ]; then
      hits=$(awk -v text="$old" 'BEGIN { sub(/^[ \t]+/, "", text) } { sub(/^[ \t]+/, "") } $0 == text { print NR }' "$file")
      if [ -n "$hits" ] && [ "$(wc -l <<<"$hits")" -eq 1 ]; then
        local indent
        indent=$(sed -n "${hits}p" "$file" | sed 's/[^ \t].*//')
        new="$indent$(sed 's/^[ \t]*//' <<<"$new")"
      fi
    fi
    if [ -z "$hits" ] || [ "$(wc -l <<<"$hits")" -ne 1 ]; then
      echo "$id $unit: line gone ($file:$line)" > "$dir/verdict"; return
    fi
    at=$hits
  fi
  awk -v n="$at" -v text="$new" 'BEGIN { gsub(/\\\\/, "\\", text) } NR == n { print text; next } { print }' "$file" > "$dir/$file"
  local where=""
  [ "$at" = "$line" ] || where=" (line moved to $at)"

  # BUILD
  # A mutant that breaks the build is reported, never counted as killed.
  timeout 3600 make -C "$dir" BUILD=build JOBS="$model_jobs" "model-$target" > "$dir/build.log" 2>&1
  local rc=$?
  if [ $rc -ne 0 ]; then
    if [ $rc -eq 124 ]; then
      echo "$id $unit: build timed out$where" > "$dir/verdict"
    elif grep -q "No rule to make target 'model-$target'" "$dir/build.log"; then
      echo "$id $unit: no model target for $target$where" > "$dir/verdict"
    else
      echo "$id $unit: does not build$where" > "$dir/verdict"
    fi
    return
  fi

  # TEST
  timeout 1800 make -C "$dir" BUILD=build JOBS="$model_jobs" "${args[@]}" > "$dir/run.log" 2>&1
  rc=$?
  local verdict
  if [ $rc -eq 124 ]; then
    verdict="SURVIVED (wall-clock time-out is no kill)"
  elif [ $rc -ne 0 ] && grep -q 'no group lists' "$dir/run.log"; then
    verdict="test not found ($test)"
  elif [ $rc -ne 0 ] && grep -Eq '([1-9][0-9]* failed|[1-9][0-9]* failures|FAIL|MISMATCH|WATCHDOG|watchdog|Assertion failed|mismatch)' "$dir/run.log"; then
    verdict="killed by $test"
  elif [ $rc -ne 0 ]; then
    verdict="SURVIVED (test failed without a reported check)"
  else
    verdict="SURVIVED"
  fi
  echo "$id $unit: $verdict$where, $((SECONDS - start)) s" > "$dir/verdict"
}
# A copy's tree and build take most of a gigabyte, so only its logs and verdict are kept
run_and_clean() {
  run_one "$@"
  local dir=$work/$1
  rm -rf "$dir/build" "$dir/rtl" "$dir/dv" "$dir/syn" "$dir/Makefile"
}
export -f run_one run_and_clean
export work table model lanes model_jobs

# Rows on the top-level model go first, because they take longest.
tail -n +2 "$table" | awk -F'\t' '{ print ($9 ~ /^test-top/ ? 0 : 1) "\t" $0 }' | sort -s -t$'\t' -k1,1n | cut -f2- |
while IFS=$'\t' read -r id unit file line kind op old new test; do
  [ "$want" = "  " ] || [[ "$want" == *" $unit "* ]] || [[ "$want" == *" $id "* ]] || continue
  printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$unit" "$file" "$line" "$new" "$test" "$old"
done | xargs -0 -n 7 -P "$parallel" bash -c 'run_and_clean "$@"' _

killed=0 survived=0 waived=0 other=0
for v in "$work"/*/verdict; do
  [ -f "$v" ] || continue
  id=$(basename "$(dirname "$v")")
  [ "$want" = "  " ] || grep -q -- "$(printf '^%s\t' "$id")" <(tail -n +2 "$table" | awk -F'\t' -v w="$want" 'index(w, " " $2 " ") || index(w, " " $1 " ")') || continue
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
