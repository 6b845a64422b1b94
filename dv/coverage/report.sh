#!/usr/bin/env bash
# Report line and branch coverage and the plan's cover points over the named runs
set -uo pipefail

out=$1
shift
status=0
failed=0
known=0
for name in "$@"; do
  case $(cat "$out/run/$name/status" 2>/dev/null) in
    passed) ;;
    known) known=$((known + 1)) ;;
    *) failed=$((failed + 1)) ;;
  esac
done
cat "$out"/run/*/seconds 2>/dev/null | sort > "$out/run_seconds.txt"

units=()
all=()
logs=()
for name in "$@"; do
  [ -f "$out/data/$name.dat" ] || continue
  all+=("$out/data/$name.dat")
  case $name in
    unit_*) units+=("$out/data/$name.dat") ;;
    top_*) logs+=("$out/run/$name/log.txt") ;;
  esac
done

python3 dv/coverage/cov_report.py dv/coverage/exclusions.txt "${units[@]}" > "$out/report-unit.txt"
echo "coverage of the unit tests alone: $(grep '^coverage line' "$out/report-unit.txt"), $(grep '^coverage branch' "$out/report-unit.txt")"
[ $known -eq 0 ] || echo "coverage: $known runs are known failures and their data is counted"
python3 dv/coverage/cov_report.py dv/coverage/exclusions.txt "${all[@]}" > "$out/report.txt" || status=1
grep -v '^coverage' "$out/report.txt" | awk '$NF + 0 < 100'
grep '^coverage' "$out/report.txt"

# Cover points of the plan, from the tallies that each top-level run prints, the
# full-size runs of the test step among them
read -r -a full <<< "${FULL_LOGS:-}"
python3 dv/coverage/cover_report.py dv/coverage/cover_points.txt "${logs[@]}" "${full[@]}" > "$out/cover-points.txt" \
  || status=1
cat "$out/cover-points.txt"

if [ $failed -gt 0 ]; then
  echo "coverage: $failed of $# runs failed or wrote no data"
  status=1
fi
exit $status
