#!/usr/bin/env bash
# Build every unit test and the top-level tests with coverage, run them, and report
set -euo pipefail
cd "$(dirname "$0")/../.."

out=$(realpath -m "${1:-build/coverage}")
jobs=${COVERAGE_JOBS:-$(nproc)}
flags=(--cc --exe --build --assert --timing -O2 -Wno-fatal -Wno-lint -Wno-style --x-assign unique
  --x-initial unique -CFLAGS "-O1 -std=c++17" -Irtl -j "$jobs" --coverage-line)
# The unit builds take one job each, since the top-level build runs beside them
unit_flags=("${flags[@]}")
unit_flags[${#unit_flags[@]}-2]=1
mkdir -p "$out/data"
rm -f "$out"/data/*.dat "$out/failed.txt" "$out/known.txt" "$out/unit-runs.txt" "$out/top-runs.txt"

# Run one simulation in a folder of its own, keeping its data file
run() {
  local listed=$1 name=$2 sim=$3
  shift 3
  mkdir -p "$out/run/$name"
  rm -f "$out/run/$name/coverage.dat"
  if ! (cd "$out/run/$name" && "$sim" "$@" > log.txt 2>&1 < /dev/null); then
    # A run listed in the known failures still counts the lines it reached
    if [ "$listed" = yes ]; then
      echo "coverage run $name: known failure, listed in the known issues"
      echo "$name" >> "$out/known.txt"
    else
      echo "coverage run $name failed (see $out/run/$name/log.txt)"
      echo "$name" >> "$out/failed.txt"
    fi
  elif [ "$listed" = yes ]; then
    echo "coverage run $name passes but is listed as a known failure"
  fi
  if [ -f "$out/run/$name/coverage.dat" ]; then
    cp "$out/run/$name/coverage.dat" "$out/data/$name.dat"
  else
    echo "coverage run $name wrote no data"
    echo "$name" >> "$out/failed.txt"
  fi
  return 0
}
export -f run
export out

# List one simulation to run once every build is done, with whether it is a known
# failure (the kind, name, size and seed of its line in the known failures)
queue() {
  local list=$1 key=$2 listed=no
  shift 2
  grep -q "^$key " dv/known_failures.txt && listed=yes
  echo "$listed $*" >> "$out/$list"
}

# Build the top level in the background while the unit tests build and run, since
# it takes the longest
echo "coverage build top (in the background)"
top_sources=$(ls dv/sva/*.sv dv/top/*.sv dv/top/*.cpp; ls dv/model/*.cpp | grep -v '/test_')
mkdir -p "$out/top"
read -r -a layout_params <<< "${LAYOUT_PARAMS:?the layout size parameters come from the Makefile}"
verilator "${flags[@]}" -Mdir "$out/top" -f rtl/bw_top.f $top_sources -CFLAGS -I"$PWD/dv/model" --top-module bw_top \
  "${layout_params[@]}" -o sim > "$out/top.log" 2>&1 &
top_build=$!

for dir in dv/unit/*/; do
  unit=$(basename "$dir")
  echo "coverage build $unit"
  extra=()
  [ -f "$dir/vflags" ] && read -r -a extra <<< "$(tr '\n' ' ' < "$dir/vflags")"
  mkdir -p "$out/unit/$unit"
  verilator "${unit_flags[@]}" -Mdir "$out/unit/$unit" -f "rtl/$unit.f" $(ls "dv/sva/${unit}_checker.sv" 2>/dev/null) \
    $(ls "$dir"*.sv "$dir"*.cpp 2>/dev/null) -CFLAGS -I"$PWD/dv/common" "${extra[@]}" -o sim > "$out/unit-$unit.log" 2>&1 || {
    echo "coverage build of $unit failed"
    kill "$top_build" 2> /dev/null
    exit 1
  }
  for seed in $(cat "$dir/seeds"); do
    queue unit-runs.txt "unit $unit unit $seed" "unit_${unit}_$seed" "$out/unit/$unit/sim" +seed="$seed" +verilator+rand+reset+2 +verilator+seed+"$seed"
  done
done

# Run the unit tests while the top level builds, and report their share alone
echo "coverage: $(wc -l < "$out/unit-runs.txt") unit runs, $jobs at a time"
xargs -P "$jobs" -L 1 bash -c 'run "$@"' _ < "$out/unit-runs.txt"
python3 dv/coverage/cov_report.py dv/coverage/exclusions.txt "$out"/data/unit_*.dat > "$out/report-unit.txt" || true
echo "coverage of the unit tests alone: $(grep '^coverage line' "$out/report-unit.txt"), $(grep '^coverage branch' "$out/report-unit.txt")"

echo "coverage: waiting for the top-level build"
wait "$top_build" || {
  echo "coverage build of the top level failed"
  exit 1
}
grep -v '^#' dv/top/tests.txt | while read -r name size seed rest; do
  [ "$size" = layout ] || continue
  queue top-runs.txt "top $name $size $seed" "top_${name}_$seed" "$out/top/sim" +test="$name" +seed="$seed" +cases="$PWD/dv/tests/cases" \
    +verilator+rand+reset+2 +verilator+seed+"$seed" $rest
done

# Run the top-level simulations side by side
echo "coverage: $(wc -l < "$out/top-runs.txt") top-level runs, $jobs at a time"
xargs -P "$jobs" -L 1 bash -c 'run "$@"' _ < "$out/top-runs.txt"

if [ -f "$out/known.txt" ]; then
  echo "coverage: $(wc -l < "$out/known.txt") runs are known failures and their data is counted"
fi
python3 dv/coverage/cov_report.py dv/coverage/exclusions.txt "$out"/data/*.dat | tee "$out/report.txt"
if [ -f "$out/failed.txt" ]; then
  echo "coverage: $(wc -l < "$out/failed.txt") runs failed or wrote no data"
  exit 1
fi
