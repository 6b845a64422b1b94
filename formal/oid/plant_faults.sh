#!/usr/bin/env bash
# Plant each order-ID proof fault in a copy of the RTL and run the job it names
set -euo pipefail
cd "$(dirname "$0")/../.."

out=$(realpath -m "${1:-build/formal-faults}")
only=${2:-}
table=formal/oid/faults.tsv
limit=${FAULT_SECONDS:-1800}
status=0
row=0

while IFS=$'\t' read -r job file old new; do
  case $job in job | "#"*) continue ;; esac
  row=$((row + 1))
  [ -n "$only" ] && [ "$job" != "$only" ] && [ "$row" != "$only" ] && continue
  [ -f "formal/oid/$job.sby" ] || { echo "fault $row $job: no such job"; status=1; continue; }

  # Copy the RTL and the harness so that the job's relative paths still resolve
  dir=$out/$row-$job
  rm -rf "$dir"
  mkdir -p "$dir/formal"
  cp -r rtl "$dir/"
  cp -r formal/oid "$dir/formal/"

  # Apply the fault, which must match exactly one line
  if ! python3 - "$dir/$file" "$old" "$new" <<'PY'; then
import sys
path, old, new = sys.argv[1:4]
lines = open(path).read().split("\n")
hits = [i for i, line in enumerate(lines) if old in line]
if len(hits) != 1:
    print(f"fault text matches {len(hits)} lines of {path}")
    sys.exit(1)
lines[hits[0]] = lines[hits[0]].replace(old, new)
open(path, "w").write("\n".join(lines))
print(f"planted at line {hits[0] + 1}: {lines[hits[0]].strip()}")
PY
    echo "fault $row $job: not applied"
    status=1
    continue
  fi

  # Run the job on the copy and expect it to fail on an assertion
  echo "fault $row $job: running"
  start=$(date +%s)
  if (cd "$dir/formal/oid" && timeout "$limit" sby -f -d "$dir/run" "$job.sby") > "$dir/run.log" 2>&1; then
    echo "fault $row $job: survived, the job passed"
    status=1
  elif grep -q 'DONE (FAIL' "$dir/run.log"; then
    where=$(grep -o 'failed assertion .*' "$dir/run.log" | head -1)
    echo "fault $row $job: caught in $(($(date +%s) - start)) s, $where"
  else
    echo "fault $row $job: undecided, the job ended without a failed assertion"
    status=1
  fi
done < "$table"

exit $status
