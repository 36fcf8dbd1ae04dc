#!/usr/bin/env bash
set -uo pipefail
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
work=$(realpath -m "${BUILD:-build}")/mutants
parallel=${MUTANT_JOBS:-4}
model_jobs=${MUTANT_MODEL_JOBS:-2}
# Targets whose rows share one copy. A small testbench compiles in less time than its rows'
# copies would take from the ccache, so the others take one copy per row.
shared=" ${MUTANT_SHARED:-test-top-named test-sch} "
want=" $* "
rm -rf "$work"
mkdir -p "$work/groups" "$work/runs"

# The reference model library does not change with the RTL, so every copy starts
# from the one already built. Copies keep their times, so make finds it current.
model=$(realpath -m "${BUILD:-build}")/model
lanes=$(realpath -m "${BUILD:-build}")

# COPY OF THE TREE
# The lane libraries are copied too, and make rebuilds one when a mutant touches its sources.
# Only the library and its stub are copied, because the rest of a lane folder (mostly
# precompiled headers) is some 140 MB that no build of the copy reads.
copy_tree() {
  local dir=$1 lane
  rm -rf "$dir"; mkdir -p "$dir"
  cp -a Makefile rtl dv "$dir"/
  [ -d syn ] && cp -a syn "$dir"/
  [ -d sw ] && cp -a sw "$dir"/
  if [ -f "$model/libbgnmodel.a" ]; then
    mkdir -p "$dir/build" && cp -a "$model" "$dir/build/"
  fi
  for lane in "$lanes"/lane-*; do
    [ -d "$lane" ] || continue
    mkdir -p "$dir/build/${lane##*/}"
    cp -a "$lane"/lib*.a "$lane"/*.sv "$dir/build/${lane##*/}/"
  done
}

# Builds the model of a target in a copy. A mutant that breaks the build is reported, never
# counted as killed.
build_model() {
  local dir=$1 target=$2 rc
  timeout 3600 make -C "$dir" BUILD=build JOBS="$model_jobs" "model-$target" > "$dir/build.log" 2>&1
  rc=$?
  if [ $rc -eq 124 ]; then
    echo "build timed out"
  elif [ $rc -ne 0 ] && grep -q "No rule to make target 'model-$target'" "$dir/build.log"; then
    echo "no model target for $target"
  elif [ $rc -ne 0 ]; then
    echo "does not build"
  fi
}

# Runs a row's test column (a make target, optionally followed by variable settings) in a
# copy, with the plusargs given, and prints the verdict
run_test() {
  local dir=$1 test=$2 args=$3 rc
  local -a words
  read -r -a words <<<"$test"
  timeout 1800 make -C "$dir" BUILD=build JOBS="$model_jobs" "${words[@]}" MUTANT_ARGS="$args" > "$dir/run.log" 2>&1
  rc=$?
  if [ $rc -eq 124 ]; then
    echo "SURVIVED (wall-clock time-out is no kill)"
  elif [ $rc -ne 0 ] && grep -q 'no group lists' "$dir/run.log"; then
    echo "test not found ($test)"
  elif [ $rc -ne 0 ] && grep -Eq '([1-9][0-9]* failed|[1-9][0-9]* failures|FAIL|MISMATCH|WATCHDOG|watchdog|Assertion failed|mismatch)' "$dir/run.log"; then
    echo "killed by $test"
  elif [ $rc -ne 0 ]; then
    echo "SURVIVED (test failed without a reported check)"
  else
    echo "SURVIVED"
  fi
}

# ONE COPY PER ROW
# Rows outside the shared targets, and those of a group copy that does not build, each take a
# copy and a build of their own.
run_one() {
  local id=$1 unit=$2 file=$3 line=$4 new=$5 test=$6 old=$7
  local dir=$work/runs/$id target=${6%% *} at start=$SECONDS failure
  copy_tree "$dir"

  # LOCATE THE LINE
  # A line moved by later edits is followed only when its text occurs exactly once. A line that
  # was only indented anew (moved into a generate block) is followed by its text without the
  # leading blanks, and the fault takes the new indentation (schemata.py, as for the group copies).
  printf '%s\t%s\t%s\t%s\t\t\t%s\t%s\n' "$id" "$unit" "$file" "$line" "$old" "$new" > "$dir.row"
  at=$(python3 dv/mutants/schemata.py --plain "$dir" "$dir.row" | awk -v id="$id" '$1 == id && $2 == "applied" { print $3 }')
  if [ -z "$at" ]; then
    echo "$id $unit: line gone ($file:$line)" > "$dir.verdict"; return
  fi
  local where=""
  [ "$at" = "$line" ] || where=" (line moved to $at)"

  failure=$(build_model "$dir" "$target")
  if [ -n "$failure" ]; then
    echo "$id $unit: $failure$where" > "$dir.verdict"
  else
    echo "$id $unit: $(run_test "$dir" "$test" ""), own copy$where, $((SECONDS - start)) s" > "$dir.verdict"
  fi
}

# GROUP COPIES
# Rows that run on one test model share one copy of the tree. schemata.py puts each row's fault
# in its own copy of the module that holds the line, and the row's test runs with
# +bgn_mutant=<id>, so that only that copy drives the module's outputs.
build_group() {
  local target=$1 dir=$work/groups/$1 start=$SECONDS failure
  copy_tree "$dir"
  if ! python3 dv/mutants/schemata.py "$dir" "$work/groups/$target.rows" > "$work/groups/$target.applied" 2> "$dir/build.log"; then
    echo "schemata: $(tail -n 1 "$dir/build.log")" > "$work/groups/$target.failed"; return
  fi
  failure=$(build_model "$dir" "$target")
  [ -z "$failure" ] || { echo "$failure" > "$work/groups/$target.failed"; return; }
  echo "$((SECONDS - start))" > "$work/groups/$target.built"
}

# A run takes hard links of the built group copy, so that no rebuild is needed and the
# logs of runs side by side stay apart. The group copy itself never runs a test.
run_in_group() {
  local dir=$work/runs/$1 name=$2 target=$3 test=$4 mutant=$5 start=$SECONDS
  cp -al "$work/groups/$target" "$dir"
  if [ -n "$(make -s -n -C "$dir" BUILD=build "model-$target" 2>&1 | grep -v '^make')" ]; then
    echo "$name: group copy not current" > "$dir.verdict"; return
  fi
  echo "$name: $(run_test "$dir" "$test" "${mutant:++bgn_mutant=$mutant}"), $((SECONDS - start)) s" > "$dir.verdict"
}
dispatch() {
  local -a field
  IFS=$'\t' read -r -a field <<<"$1"
  case ${field[0]} in
    build) build_group "${field[1]}" ;;
    group) run_in_group "${field[1]}" "${field[2]}" "${field[3]}" "${field[4]}" "${field[5]:-}" ;;
    *) run_one "${field[@]:1}" ;;
  esac
}
export -f copy_tree build_model run_test run_one build_group run_in_group dispatch
export work table model lanes model_jobs

# ROWS
# Rows on the top-level model go first, because they take longest
tail -n +2 "$table" | awk -F'\t' '{ print ($9 ~ /^test-top/ ? 0 : 1) "\t" $0 }' | sort -s -t$'\t' -k1,1n | cut -f2- |
while IFS=$'\t' read -r id unit file line kind op old new test; do
  [ "$want" = "  " ] || [[ "$want" == *" $unit "* ]] || [[ "$want" == *" $id "* ]] || continue
  printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$file" "$line" "$kind" "$op" "$old" "$new" "$test"
done > "$work/rows.tsv"
[ -s "$work/rows.tsv" ] || { echo "mutants: no rows for$want"; exit 1; }
awk -F'\t' -v dir="$work/groups" '{ split($9, word, " "); print > (dir "/" word[1] ".rows") }' "$work/rows.tsv"

# JOBS
# A job line is tab separated: build and a target; group, key, name, target, test and mutant;
# or own and the row's fields.
own_rows() {
  while IFS=$'\t' read -r id unit file line kind op old new test; do
    printf 'own\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$file" "$line" "$new" "$test" "$old"
  done < "$work/groups/$1.rows"
}
run_jobs() {
  tr '\n' '\0' | xargs -0 -n 1 -P "$parallel" bash -c 'dispatch "$1"' _
}

# BUILD THE GROUPS
# The group builds start first, because the top-level one takes longest, and the rows with
# a copy of their own run beside them.
cut -f9 "$work/rows.tsv" | awk '{ print $1 }' | awk '!seen[$0]++' > "$work/targets"
{
  while read -r target; do [[ "$shared" == *" $target "* ]] && printf 'build\t%s\n' "$target"; done < "$work/targets"
  while read -r target; do [[ "$shared" == *" $target "* ]] || own_rows "$target"; done < "$work/targets"
} | run_jobs

# RUN THE GROUPS
# Every group first runs each of its tests with no fault selected, and must pass there.
# A group that did not build runs its rows with a copy each.
while read -r target; do
  [[ "$shared" == *" $target "* ]] || continue
  rows=$work/groups/$target.rows
  if [ -f "$work/groups/$target.built" ]; then
    cut -f9 "$rows" | awk '!seen[$0]++' |
      awk -v t="$target" '{ printf "group\tunmutated-%s-%d\tunmutated %s\t%s\t%s\n", t, NR, $0, t, $0 }'
    while IFS=$'\t' read -r id unit file line kind op old new test; do
      grep -q "^$id gone" "$work/groups/$target.applied" && { echo "$id $unit: line gone ($file:$line)" > "$work/runs/$id.verdict"; continue; }
      printf 'group\t%s\t%s %s\t%s\t%s\t%s\n' "$id" "$id" "$unit" "$target" "$test" "$id"
    done < "$rows"
  else
    own_rows "$target"
  fi
done < "$work/targets" | run_jobs

# REPORT
killed=0 survived=0 waived=0 other=0
while read -r target; do
  [[ "$shared" == *" $target "* ]] || continue
  rows=$work/groups/$target.rows
  if [ -f "$work/groups/$target.built" ]; then
    echo "group $target: $(wc -l < "$rows") rows in one copy, built in $(cat "$work/groups/$target.built") s"
    for v in "$work"/runs/unmutated-"$target"-*.verdict; do
      case $(cat "$v") in
        *": SURVIVED, "*) ;;
        *) echo "group $target: the copy with no fault selected fails: $(cat "$v")"; touch "$work/groups/$target.broken" ;;
      esac
    done
  else
    echo "group $target: one copy per row$([ -f "$work/groups/$target.failed" ] && echo " ($(cat "$work/groups/$target.failed"))")"
  fi
done < "$work/targets"
while IFS=$'\t' read -r id unit file line kind op old new test; do
  target=${test%% *}
  v=$work/runs/$id.verdict
  if [ -f "$work/groups/$target.broken" ]; then
    echo "$id $unit: not run, the group copy fails with no fault selected"; other=$((other + 1)); continue
  fi
  [ -f "$v" ] || { echo "$id $unit: no verdict"; other=$((other + 1)); continue; }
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
done < <(sort "$work/rows.tsv")

# A copy's tree and build take most of a gigabyte, so only the logs and verdicts are kept
find "$work/groups" "$work/runs" -mindepth 1 -maxdepth 1 -type d | while read -r dir; do
  rm -rf "$dir/build" "$dir/rtl" "$dir/dv" "$dir/syn" "$dir/Makefile"
done
echo "mutants: $killed killed, $survived survived, $waived waived, $other not run"
[ $((killed + survived + waived)) -gt 0 ] && [ $survived -eq 0 ] && [ $waived -le 2 ] && [ $other -eq 0 ]
