#!/usr/bin/env bash
# Planted faults of the proofs, from one fault table
set -euo pipefail
cd "$(dirname "$0")/.."

table=${1:?usage: plant_faults.sh TABLE OUT [JOB...]}
out=$(realpath -m "${2:-build/formal-faults}")
shift 2 || shift $#
limit=${FAULT_SECONDS:-1800}
mkdir -p "$out"

[ -f "$table" ] || { echo "fault table missing"; exit 1; }

# Take the jobs named on the command line, or every row
wanted=" $* "
missed=0
count=0

while IFS=$'\t' read -r job file old new what; do
  case "$job" in "" | "#"* | job) continue ;; esac
  if [ -n "${wanted// /}" ] && [[ "$wanted" != *" $job "* ]]; then continue; fi
  count=$((count + 1))
  sby_file=$(ls formal/*/"$job.sby" 2>/dev/null | head -1)
  [ -n "$sby_file" ] || { echo "fault $job: no such job"; missed=$((missed + 1)); continue; }
  dir=$out/$job
  rm -rf "$dir" && mkdir -p "$dir"
  cp -r rtl formal "$dir/"

  # Apply the fault to the copy, to exactly one line that holds the old text
  if ! python3 - "$dir/$file" "$old" "$new" <<'PY'; then
import sys
path, old, new = sys.argv[1], sys.argv[2], sys.argv[3]
lines = open(path).read().split("\n")
matches = [index for index, text in enumerate(lines) if text.strip() == old]
if len(matches) != 1:
    sys.exit(1)
index = matches[0]
indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
lines[index] = indent + new
open(path, "w").write("\n".join(lines))
PY
    echo "fault $job: its line is not found exactly once in $file"
    missed=$((missed + 1))
    continue
  fi

  # Run the job on the copy; only a FAIL counts, an error or a time-out does not
  echo "fault $job: ${what:-running}"
  start=$(date +%s)
  (cd "$dir/$(dirname "$sby_file")" && timeout "$limit" sby -f -d "$dir/run" "$job.sby") > "$dir/run.log" 2>&1 || true
  seconds=$(($(date +%s) - start))
  if grep -q "DONE (FAIL" "$dir/run.log"; then
    step=$(grep -o "failed assertion .* step [0-9]*" "$dir/run.log" | grep -o "step [0-9]*$" | head -1 || true)
    echo "fault $job: caught, the job fails in $seconds s${step:+ at $step}"
  else
    echo "fault $job: MISSED, the job did not fail (last lines of $dir/run.log)"
    tail -5 "$dir/run.log"
    missed=$((missed + 1))
  fi
done < "$table"

[ "$count" -gt 0 ] || { echo "no fault matches the jobs named"; exit 1; }
echo "planted faults: $count run, $missed missed"
[ "$missed" -eq 0 ]
