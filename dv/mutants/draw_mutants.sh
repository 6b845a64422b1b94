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
# MUTANT_WIRES=1 also admits wires declared with their logic (wire x = a && b;), which
# the earlier draws left out, for a unit whose changed logic sits in such lines
python3 dv/mutants/mutate.py candidates ${MUTANT_WIRES:+--wires} $files > "$pool"

# With MUTANT_SINCE set to a revision, keep only the lines changed since it, so that a
# later landing draws from the logic it changed
if [ -n "${MUTANT_SINCE:-}" ]; then
  for file in $files; do
    git diff -U0 "$MUTANT_SINCE" -- "$file" |
      awk -v file="$file" '/^@@/ {
        split($3, range, ","); first = substr(range[1], 2); lines = (range[2] == "") ? 1 : range[2]
        for (offset = 0; offset < lines; offset++) print file ":" first + offset ":"
      }'
  done > "$pool.changed"
  grep -F -f "$pool.changed" "$pool" > "$pool.kept" || true
  mv "$pool.kept" "$pool"
  echo "lines changed since $MUTANT_SINCE that a fault can be made on: $(wc -l < "$pool")"
  [ -s "$pool" ] || { echo "no changed line to draw from"; rm -f "$pool" "$pool.changed"; exit 1; }
fi

# Keep lines already in the table out of the draw
if [ -f "$table" ]; then
  grep -v "^#" "$table" | tail -n +2 | cut -f3,4 | tr '\t' ':' | sed 's/$/:/' > "$pool.used"
  grep -v -F -f "$pool.used" "$pool" > "$pool.free" || true
else
  printf 'id\tunit\tfile\tline\tkind\toperator\told\tnew\ttest\n' > "$table"
  cp "$pool" "$pool.free"
fi

# Number past every id ever used, retired rows included, so that no id is reused
next_id() {
  local last
  last=$(grep -o -E '^(# )?M[0-9]+' "$table" | grep -o -E '[0-9]+' | sort -n | tail -1 || true)
  echo $((10#${last:-0} + 1))
}

next=$(next_id)
# MUTANT_KINDS=control (or data) draws the whole count as one kind, to replace rows
# of that kind that left the table
read -r -a kinds <<< "${MUTANT_KINDS:-control data}"
half=$((count / ${#kinds[@]}))
for kind in "${kinds[@]}"; do
  grep ":$kind\$" "$pool.free" | shuf -n "$half" --random-source=<(yes "bellwort-$kind-$next") |
    while IFS=: read -r file line _; do
      unit=bw_$(basename "$(dirname "$file")")
      IFS=$'\t' read -r operator old new < <(python3 dv/mutants/mutate.py make "$file" "$line")
      printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\ttest-unit-%s\n' "$next" "$unit" "$file" "$line" "$kind" \
        "$operator" "$old" "$new" "$unit" >> "$table"
      next=$((next + 1))
    done
  next=$(next_id)
done
rm -f "$pool" "$pool.used" "$pool.free" "$pool.changed"
echo "mutant table: $(($(grep -v "^#" "$table" | wc -l) - 1)) rows"
