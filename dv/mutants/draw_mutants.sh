#!/usr/bin/env bash
# Draw mutant lines with shuf and add them to the mutant table
set -euo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
count=${1:-30}
pool=$(mktemp)

# List candidate lines in the units' own RTL, or in the files given after the count
# (a later unit's share is drawn from its own files only)
shift || true
files=${*:-$(ls rtl/*/bw_*.v | grep -v -e '^rtl/common/' -e '^rtl/top/')}
python3 dv/mutants/mutate.py candidates $files > "$pool"

# Keep lines already in the table out of the draw
if [ -f "$table" ]; then
  grep -v "^#" "$table" | tail -n +2 | cut -f3,4 | tr '\t' ':' > "$pool.used"
  grep -v -F -f "$pool.used" "$pool" > "$pool.free" || true
else
  printf 'id\tunit\tfile\tline\tkind\toperator\told\tnew\ttest\n' > "$table"
  cp "$pool" "$pool.free"
fi

next=$(($(grep -v "^#" "$table" | tail -n +2 | wc -l) + 1))
half=$((count / 2))
for kind in control data; do
  grep ":$kind\$" "$pool.free" | shuf -n "$half" --random-source=<(yes "bellwort-$kind-$next") |
    while IFS=: read -r file line _; do
      unit=bw_$(basename "$(dirname "$file")")
      IFS=$'\t' read -r operator old new < <(python3 dv/mutants/mutate.py make "$file" "$line")
      printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\ttest-unit-%s\n' "$next" "$unit" "$file" "$line" "$kind" \
        "$operator" "$old" "$new" "$unit" >> "$table"
      next=$((next + 1))
    done
  next=$(($(grep -v "^#" "$table" | tail -n +2 | wc -l) + 1))
done
rm -f "$pool" "$pool.used" "$pool.free"
echo "mutant table: $(($(grep -v "^#" "$table" | wc -l) - 1)) rows"
