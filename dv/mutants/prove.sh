#!/usr/bin/env bash
# Proves mutant rows equivalent to the RTL with eqy, one configuration per row.
# usage: prove.sh ID...
set -uo pipefail
cd "$(dirname "$0")/../.."
root=$PWD
table=dv/mutants/mutants.tsv
work=$(realpath -m "${BUILD:-build}")/mutant-proofs
jobs=${PROOF_JOBS:-2}
[ $# -gt 0 ] || { echo "prove.sh: no row given" >&2; exit 2; }
command -v eqy > /dev/null || { echo "prove.sh: eqy not found" >&2; exit 2; }

failed=0
for id in "$@"; do
  config=dv/mutants/$id.eqy
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  if [ ! -f "$config" ] || [ -z "$row" ]; then
    echo "$id: no configuration or no row"; failed=$((failed + 1)); continue
  fi
  IFS=$'\t' read -r _ _ file line _ _ old new _ <<<"$row"
  dir=$work/$id
  start=$SECONDS

  # GOLD AND MUTANT TREES
  # The gold side reads the RTL through a link and the gate side a copy with the
  # row applied. The copy's file lists are rewritten to point into the copy.
  rm -rf "$dir"; mkdir -p "$dir/mutant"
  ln -s "$root/rtl" "$dir/rtl"
  cp -a rtl "$dir/mutant/"
  find "$dir/mutant/rtl" -name '*.f' -exec sed -i 's#\(^\|-f \)rtl/#\1mutant/rtl/#' {} +

  # APPLY THE ROW
  # The line is followed as in run.sh when its old text occurs exactly once.
  at=$line
  if [ "$(sed -n "${line}p" "$file")" != "$old" ]; then
    hits=$(grep -nxF -- "$old" "$file" | cut -d: -f1)
    if [ -z "$hits" ] || [ "$(wc -l <<<"$hits")" -ne 1 ]; then
      echo "$id: line gone ($file:$line)"; failed=$((failed + 1)); continue
    fi
    at=$hits
  fi
  awk -v n="$at" -v text="$new" 'BEGIN { gsub(/\\\\/, "\\", text) } NR == n { print text; next } { print }' \
    "$file" > "$dir/mutant/$file"
  if cmp -s "$file" "$dir/mutant/$file"; then
    echo "$id: the row changes nothing"; failed=$((failed + 1)); continue
  fi

  # PROOF
  # Only a run in which every partition is proved counts. A partition that
  # no strategy proves, a tool error or a missing summary fails the row. A
  # strategy that gives up on a partition is logged and the next one is tried.
  (cd "$dir" && eqy -j "$jobs" -f "$root/$config" -d eqy) > "$dir/eqy.log" 2>&1
  rc=$?
  proved=$(grep -c 'Successfully proved equivalence of partition' "$dir/eqy.log")
  parts=$(grep -c '' "$dir/eqy/partition.list" 2>/dev/null)
  if [ $rc -eq 0 ] && grep -q 'DONE (PASS, rc=0)' "$dir/eqy.log" && [ "$proved" -gt 0 ] &&
     [ "$proved" = "$parts" ] && ! grep -Eq 'Failed to prove|ERROR' "$dir/eqy.log"; then
    echo "$id: proved equivalent, $proved partitions, $((SECONDS - start)) s"
  else
    grep -E 'Failed to prove|ERROR|DONE' "$dir/eqy.log" | tail -n 20
    echo "$id: NOT proved (eqy exit $rc), log in $dir/eqy.log"
    failed=$((failed + 1))
  fi
done

[ $failed -eq 0 ]
