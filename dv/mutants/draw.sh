#!/usr/bin/env bash
set -euo pipefail
if ! { [ $# -eq 4 ] && [ "$1" != --at ]; } && ! { [ $# -eq 5 ] && [ "$1" = --at ]; }; then
  echo "usage: draw.sh UNIT COUNT SEED_NAME TEST_TARGET" >&2
  echo "       draw.sh --at UNIT FILE LINE TEST_TARGET   (a line chosen for its feature)" >&2
  exit 2
fi
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
[ -f "$table" ] || printf 'id\tunit\tfile\tline\tkind\toperator\told\tnew\ttest\n' > "$table"

# Candidate lines: code only, no declarations, comments, ports or blank lines
candidates() {
  for f in rtl/"$unit"/*.v; do
    # Macro mappings are read only by synthesis and by macro builds of a testbench
    case $f in *_macro.v) continue ;; esac
    awk -v f="$f" '
      /^[[:space:]]*\/\// { next }
      /^[[:space:]]*$/ { next }
      /^[[:space:]]*(module|input|output|inout|wire|reg|localparam|parameter|integer|genvar|`|end|begin|else[[:space:]]*begin|\)|\.|for[[:space:]]*\()/ { next }
      { printf "%s\t%d\t%s\n", f, NR, $0 }' "$f"
  done
}

is_control() { grep -Eq '(if *\(|case|state|_valid|_ready|_busy|_idle|_last|_first|_en\b|_kill|_free|<= *1.b[01])' <<<"$1"; }

# Fixed operator list, first that applies to the line wins
mutate() {
  local line=$1
  local ops=('s/==/!=/' 's/!=/==/' 's/&&/||/' 's/||/\&\&/' "s/1'b1/1'b0/" "s/1'b0/1'b1/" 's/ <= / < /' 's/>=/>/' 's/ + / - /' 's/ - / + /' 's/!\([a-z_]\)/\1/' 's/~\([a-z_(]\)/\1/' 's/ \^ / | /' 's/ & / | /' 's/ | / \& /')
  local op new
  # A relational operator is only mutated where it cannot be a non-blocking assignment
  if ! grep -Eq '^[[:space:]]*(if|else if|assign)[[:space:]]*\(?' <<<"$line"; then
    ops=("${ops[@]/s\/ <= \/ < \//}")
  fi
  for op in "${ops[@]}"; do
    [ -n "$op" ] || continue
    new=$(sed "$op" <<<"$line")
    if [ "$new" != "$line" ]; then printf '%s\t%s\n' "$op" "$new"; return 0; fi
  done
  return 1
}

# A row that left the table keeps its number, so the next one follows the highest
next_id=$(( $(tail -n +2 "$table" | cut -f1 | tr -d M | sed 's/^0*//' | sort -n | tail -n 1) + 1 ))

# CHOSEN LINE
# A line chosen for its feature may also be a net declaration with an assignment, which
# the draw leaves out. Its fault is still the first operator of the list that applies.
if [ "$1" = --at ]; then
  unit=$2 file=$3 line=$4 test=$5
  text=$(sed -n "${line}p" "$file")
  if grep -Eq '^[[:space:]]*(//|$)' <<<"$text"; then
    echo "draw.sh: $file:$line holds no code" >&2; exit 1
  fi
  if is_control "$text"; then kind=control; else kind=datapath; fi
  result=$(mutate "$text") || { echo "draw.sh: no operator applies to $file:$line" >&2; exit 1; }
  op=${result%%$'\t'*}; new=${result#*$'\t'}
  printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$unit" "$file" "$line" "$kind" "$op" "$text" "$new" "$test" >> "$table"
  exit 0
fi

unit=$1 count=$2 seed=$3 test=$4
want_ctrl=$(( (count + 1) / 2 ))
want_data=$(( count - want_ctrl ))
while IFS=$'\t' read -r file line text; do
  [ "$want_ctrl" -eq 0 ] && [ "$want_data" -eq 0 ] && break
  if is_control "$text"; then kind=control; [ "$want_ctrl" -gt 0 ] || continue
  else kind=datapath; [ "$want_data" -gt 0 ] || continue; fi
  result=$(mutate "$text") || continue
  op=${result%%$'\t'*}; new=${result#*$'\t'}
  printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$unit" "$file" "$line" "$kind" "$op" "$text" "$new" "$test" >> "$table"
  next_id=$((next_id + 1))
  if [ "$kind" = control ]; then want_ctrl=$((want_ctrl - 1)); else want_data=$((want_data - 1)); fi
done < <(candidates | shuf --random-source=<(yes "$seed"))
