#!/usr/bin/env bash
# Run every active mutant against the test its row names, each on a copy of the RTL
set -euo pipefail
cd "$(dirname "$0")/../.."

out=$(realpath -m "${1:-build/mutants}")
table=dv/mutants/mutants.tsv
active=dv/mutants/active_units.txt
waivers=dv/mutants/waivers.tsv
limit=${MUTANT_SECONDS:-900}
jobs=${MUTANT_JOBS:-$(nproc)}
# MUTANT_ROWS="M88 M89" runs only those rows, with the baselines of their tests
rows=" ${MUTANT_ROWS:-} "
mkdir -p "$out"

[ -f "$table" ] || { echo "mutant table missing"; exit 1; }
[ -f "$active" ] || { echo "active unit list missing"; exit 1; }

# Run a test on a clean copy first: a mutant counts as killed only by a test that
# passes without it
run_base() {
  local test=$1
  local dir=$out/base/$test
  rm -rf "$dir" && mkdir -p "$dir"
  cp -r rtl dv tools syn sw Makefile "$dir/"
  if (cd "$dir" && timeout "$limit" make --no-print-directory "$test" BUILD=build JOBS=1) > "$dir/run.log" 2>&1; then
    echo "baseline $test: pass"
  else
    echo "baseline $test: FAIL, see $dir/run.log"
    echo "$test" >> "$out/base-failed.txt"
  fi
}

run_one() {
  local id=$1 unit=$2 file=$3 line=$4 old=$5 new=$6 test=$7
  local dir=$out/$id
  if grep -qx -- "$test" "$out/base-failed.txt"; then
    echo "$id UNCHECKED $unit $file:$line (its test fails without the mutant)"
    return
  fi
  rm -rf "$dir" && mkdir -p "$dir"
  cp -r rtl dv tools syn sw Makefile "$dir/"

  # Apply the fault to the copy only, after checking the line still holds the drawn text
  python3 - "$dir/$file" "$line" "$old" "$new" <<'PY' || { echo "$id GONE $file:$line"; return; }
import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
if number > len(lines) or lines[number - 1].strip() != old:
    # The line moved: take the nearest line that still holds the drawn text
    matches = [index + 1 for index, text in enumerate(lines) if text.strip() == old]
    if not matches:
        sys.exit(1)
    number = min(matches, key=lambda match: abs(match - number))
indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
lines[number - 1] = indent + new
open(path, "w").write("\n".join(lines))
PY

  local status=0
  # Mutants run side by side, so each simulator build takes one job
  (cd "$dir" && timeout "$limit" make --no-print-directory "$test" BUILD=build JOBS=1) > "$dir/run.log" 2>&1 || status=$?
  # A row names a unit test, or a top-level run as top-<test>-<size>-<seed>. Take
  # the simulator that the named test builds, because a unit can have more than
  # one testbench (bw_unx rows name the bw_unx_ind testbench too)
  local sim
  case $test in
    test-unit-*) sim=$dir/build/unit/${test#test-unit-}/sim ;;
    top-*) sim=$dir/build/top/$(echo "$test" | cut -d- -f3)/sim ;;
    *) sim=$dir/build/unit/$unit/sim ;;
  esac
  if [ ! -x "$sim" ]; then
    echo "$id NOT-BUILT $unit $file:$line"
  elif [ $status -eq 124 ]; then
    echo "$id TIMEOUT $unit $file:$line"
  elif [ $status -ne 0 ]; then
    echo "$id KILLED $unit $file:$line"
  elif [ -f "dv/mutants/equiv/$id.eqy" ]; then
    # A survivor with an equivalence job: prove the mutated file equal to the original
    sed -e "s#@RTL@#$PWD/rtl#" -e "s#@GOLD@#$PWD/$file#" -e "s#@GATE@#$dir/$file#" \
      "dv/mutants/equiv/$id.eqy" > "$dir/equiv.eqy"
    if (cd "$dir" && timeout "$limit" eqy -f equiv.eqy > equiv.log 2>&1); then
      echo "$id EQUIVALENT $unit $file:$line"
    else
      echo "$id SURVIVED $unit $file:$line (equivalence not proved)"
    fi
  elif [ -f "dv/mutants/equiv/$id.sby" ]; then
    # A survivor with a miter job: prove the unit and its mutated copy equal from reset
    sed -e "s#@GOLD_ROOT@#$PWD#g" -e "s#@GATE_ROOT@#$dir#g" "dv/mutants/equiv/$id.sby" > "$dir/equiv.sby"
    if (cd "$dir" && timeout "$limit" sby -f equiv.sby > equiv.log 2>&1) && grep -q "^PASS" "$dir/equiv/status"; then
      echo "$id EQUIVALENT $unit $file:$line"
    else
      echo "$id SURVIVED $unit $file:$line (equivalence not proved)"
    fi
  else
    echo "$id SURVIVED $unit $file:$line"
  fi
}
export -f run_base run_one
export out limit

rm -f "$out/base-failed.txt"
touch "$out/base-failed.txt"
grep -v "^#" "$table" | tail -n +2 | while IFS=$'\t' read -r id unit file line kind operator old new test; do
  [ -z "${rows// /}" ] || [[ "$rows" == *" $id "* ]] || continue
  if grep -qx "$unit" "$active"; then echo "$test"; fi
done | sort -u | xargs -n 1 -P "$jobs" bash -c 'run_base "$@"' _

grep -v "^#" "$table" | tail -n +2 | while IFS=$'\t' read -r id unit file line kind operator old new test; do
  [ -z "${rows// /}" ] || [[ "$rows" == *" $id "* ]] || continue
  if grep -qx "$unit" "$active"; then
    printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$unit" "$file" "$line" "$old" "$new" "$test"
  else
    echo "$id PENDING $unit (its unit tests have not passed yet)" >&2
  fi
done | xargs -0 -n 7 -P "$jobs" bash -c 'run_one "$@"' _ | sort | tee "$out/results.txt"

# Every active mutant must be killed, or waived with a reason
failed=0
while read -r id verdict rest; do
  case $verdict in
    KILLED | EQUIVALENT) ;;
    *)
      if [ -f "$waivers" ] && cut -f1 "$waivers" | grep -qx "$id"; then
        echo "$id waived: $(grep "^$id" "$waivers" | cut -f2)"
      elif grep -q "^mutant $id " dv/known_failures.txt; then
        echo "$id survives: known failure, listed in the known issues"
      else
        echo "FAIL: $id $verdict"
        failed=1
      fi
      ;;
  esac
done < "$out/results.txt"
killed=$(grep -c -E ' (KILLED|EQUIVALENT) ' "$out/results.txt" || true)
total=$(wc -l < "$out/results.txt")
echo "mutants killed or proved equivalent: $killed of $total"
exit $failed
