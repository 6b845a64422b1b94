#!/usr/bin/env bash
# Run one coverage simulation in a folder of its own and keep its data and status
set -uo pipefail

out=$1 key=$2 name=$3 sim=$4
shift 4
dir=$out/run/$name
mkdir -p "$dir" "$out/data"
rm -f "$dir/coverage.dat" "$dir/status" "$out/data/$name.dat"
listed=no
grep -q "^$key " dv/known_failures.txt && listed=yes

start=$EPOCHREALTIME
if (cd "$dir" && "$sim" "$@" > log.txt 2>&1 < /dev/null); then
  passed=yes
else
  passed=no
fi
awk -v name="$name" -v from="$start" -v to="$EPOCHREALTIME" 'BEGIN {printf "%s %.1f\n", name, to - from}' > "$dir/seconds"

# A run listed in the known failures still counts what it reached
if [ $passed = yes ] && [ $listed = yes ]; then
  echo "coverage run $name passes but is listed as a known failure"
  status=failed
elif [ $passed = yes ]; then
  echo "coverage run $name: pass"
  status=passed
elif [ $listed = yes ]; then
  echo "coverage run $name: known failure, listed in the known issues"
  status=known
else
  echo "coverage run $name failed, last lines of $dir/log.txt"
  tail -20 "$dir/log.txt"
  status=failed
fi
if [ -f "$dir/coverage.dat" ]; then
  cp "$dir/coverage.dat" "$out/data/$name.dat"
else
  echo "coverage run $name wrote no data"
  status=failed
fi
echo "$status" > "$dir/status"
