#!/usr/bin/env bash
# Draw mutant lines per unit with shuf and append the new rows to the mutant table.
# Usage: scripts/mutants_draw.sh UNIT CONTROL_COUNT DATA_COUNT TEST [SEED]
# TEST names one case as scripts/mutants_run.sh reads it (head:NAME, full:NAME, unit/SUITE:NAME or
# formal:NAME). Each new row keeps it until a run of the row against its unit's cases names a better one.
# MUTANT_FILES, when set, narrows the draw to those files of the unit (a glob under rtl/UNIT).
set -euo pipefail
unit=$1
control_count=$2
data_count=$3
test_name=$4
seed=${5:-$unit}
case $test_name in
  head:?* | full:?* | unit/*:?* | formal:?*) ;;
  *) echo "TEST must name one case (head:NAME, full:NAME, unit/SUITE:NAME or formal:NAME): $test_name"; exit 2 ;;
esac
table=dv/mutants/table.tsv
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# A line is a candidate when it is logic (an assignment or a condition) that one operator of the list can change.
files=${MUTANT_FILES:-rtl/$unit/*.sv}
# shellcheck disable=SC2086
grep -HnE '(<=|=|if \(|\? )' $files \
  | grep -vE ':\s*//|\bfor \(|^\S+:[0-9]+:\s*(localparam|parameter|typedef|input|output|import|module|package|logic|bit|int)\b' \
  | grep -E '(==|!=|&&|\|\||[^<]<[^<=]|[^>]>[^>=]|\+|-|&|\||~|1'"'"'b[01])' > "$work/candidates" || true

control_re='if \(|case|state|valid|ready|_en\b|enable|count|busy|pending|first|last|toggle|flush|done|full|empty|drop'
grep -E "$control_re" "$work/candidates" > "$work/control" || true
grep -vE "$control_re" "$work/candidates" > "$work/data" || true

random_source() {
  openssl enc -aes-256-ctr -pass pass:"$1" -nosalt < /dev/zero 2> /dev/null
}

pick() {
  local class=$1 count=$2
  [ "$count" -gt 0 ] || return 0
  shuf -n "$count" --random-source=<(random_source "$seed-$class") "$work/$class" | sed "s/^/$class\t/"
}

{ pick control "$control_count"; pick data "$data_count"; } > "$work/drawn"

[ -f "$table" ] || printf 'id\tunit\tclass\tfile\tline\toperator\told\tnew\ttest\n' > "$table"
# Numbers follow the highest id, because rows that left the table keep their numbers.
last=$(tail -n +2 "$table" | cut -f1 | sed 's/^M0*//' | sort -n | tail -1)
next=$((${last:-0} + 1))
while IFS=$'\t' read -r class rest; do
  file=${rest%%:*}
  rest=${rest#*:}
  line=${rest%%:*}
  text=${rest#*:}
  row=$(python3 scripts/mutant_operator.py "$text") || { echo "no operator applies: $file:$line"; continue; }
  operator=${row%%$'\t'*}
  new=${row#*$'\t'}
  old=$(printf '%s' "$text" | sed -E 's/^\s+//')
  printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next" "$unit" "$class" "$file" "$line" "$operator" "$old" "$new" "$test_name" >> "$table"
  next=$((next + 1))
done < "$work/drawn"
