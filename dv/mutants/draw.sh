#!/usr/bin/env bash
# Draws the mutant lines once: 15 control and 15 datapath lines across the units, each with an
# operator from the fixed list. Later draws only add rows to table.tsv, for instance one
# control row for a row that left with its line (draw.sh 1 0), and skip lines already drawn.
set -euo pipefail
cd "$(dirname "$0")/../.."
out=dv/mutants/table.tsv
seed_file=dv/mutants/draw.seed
[ -f "$seed_file" ] || { echo "missing $seed_file"; exit 1; }

candidates=$(mktemp)
/usr/bin/python3 dv/mutants/candidates.py > "$candidates"

control_rows=${1:-15}
data_rows=${2:-15}

pick() {
  grep -P "^$1\t" "$candidates" |
    awk -F'\t' -v table="$out" 'BEGIN {
        while ((getline row < table) > 0) { split(row, f, "\t"); seen[f[3] "\t" f[6]] = 1 }
      }
      !(($2 "\t" $5) in seen)' |
    shuf -n "$2" --random-source=<(yes "$(cat "$seed_file")")
}

if [ ! -f "$out" ]; then
  {
    echo "# Deliberate test bugs: one-line RTL faults applied only to copies of the tree, never to the product"
    printf 'id\tkind\tfile\tline\toperator\told\tnew\ttest\n'
  } > "$out"
fi
last=$(grep -o '^M[0-9]*' "$out" | tr -d M | sort -n | tail -1 || true)
next=$((10#${last:-0} + 1))
{ pick control "$control_rows"; pick data "$data_rows"; } | while IFS=$'\t' read -r kind file line op old new test; do
  printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next" "$kind" "$file" "$line" "$op" "$old" "$new" "$test"
  next=$((next + 1))
done >> "$out"
rm -f "$candidates"
