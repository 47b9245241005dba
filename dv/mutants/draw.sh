#!/usr/bin/env bash
# Draws the mutant lines once: 15 control and 15 datapath lines across the units, each with an
# operator from the fixed list. Later draws only add rows to table.tsv.
set -euo pipefail
cd "$(dirname "$0")/../.."
out=dv/mutants/table.tsv
seed_file=dv/mutants/draw.seed
[ -f "$seed_file" ] || { echo "missing $seed_file"; exit 1; }

candidates=$(mktemp)
/usr/bin/python3 dv/mutants/candidates.py > "$candidates"

pick() {
  grep -P "^$1\t" "$candidates" | shuf -n "$2" --random-source=<(yes "$(cat "$seed_file")")
}

if [ ! -f "$out" ]; then
  {
    echo "# Deliberate test bugs: one-line RTL faults applied only to copies of the tree, never to the product"
    printf 'id\tkind\tfile\tline\toperator\told\tnew\ttest\n'
  } > "$out"
fi
next=$(grep -c '^M' "$out" || true)
next=$((next + 1))
{ pick control 15; pick data 15; } | while IFS=$'\t' read -r kind file line op old new test; do
  printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next" "$kind" "$file" "$line" "$op" "$old" "$new" "$test"
  next=$((next + 1))
done >> "$out"
rm -f "$candidates"
