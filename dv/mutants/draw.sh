#!/usr/bin/env bash
# usage: dv/mutants/draw.sh UNIT COUNT TEST [CONTROL]
# Draws COUNT lines of rtl/UNIT.sv and rtl/UNIT_*.sv with shuf, CONTROL of them (default half) from
# control logic and the rest from the other lines, and appends one row per line to
# dv/mutants/table.tsv. Rows already drawn stay.
set -euo pipefail
unit=$1
count=$2
test=$3
control=${4:-$((count / 2))}
root=$(git rev-parse --show-toplevel)
cd "$root"
table=dv/mutants/table.tsv
[ -f "$table" ] || printf 'id\tfile\tline\tclass\told\tnew\ttest\n' > "$table"

# fixed random source, so a draw can be repeated
random_source() {
  openssl enc -aes-256-ctr -pass pass:"crn-$unit" -nosalt < /dev/zero 2> /dev/null
}

candidates=$(mktemp)
trap 'rm -f "$candidates"' EXIT
for file in rtl/"$unit".sv rtl/"$unit"_*.sv; do
  [ -f "$file" ] || continue
  python3 dv/mutants/operators.py list "$file" >> "$candidates"
done

for class in control data; do
  want=$control
  [ "$class" = data ] && want=$((count - control))
  awk -F'\t' -v c="$class" '$3 == c' "$candidates" |
    shuf --random-source=<(random_source) -n "$want" |
    while IFS=$'\t' read -r file line _; do
      python3 dv/mutants/operators.py row "$file" "$line" "$class" "$test" "$table"
    done
done
