#!/usr/bin/env bash
# Build every unit test and the top-level tests with coverage, run them, and report
set -euo pipefail
cd "$(dirname "$0")/../.."

out=$(realpath -m "${1:-build/coverage}")
flags=(--cc --exe --build --assert --timing -O2 -Wno-fatal -Wno-lint -Wno-style --x-assign unique
  --x-initial unique -CFLAGS "-O1 -std=c++17" -Irtl -j "$(nproc)" --coverage-line)
mkdir -p "$out/data"
rm -f "$out"/data/*.dat "$out/failed.txt" "$out/runs.txt"

# Run one simulation in a folder of its own, keeping its data file
run() {
  local name=$1 sim=$2
  shift 2
  mkdir -p "$out/run/$name"
  rm -f "$out/run/$name/coverage.dat"
  if ! (cd "$out/run/$name" && "$sim" "$@" > log.txt 2>&1 < /dev/null); then
    echo "coverage run $name failed (see $out/run/$name/log.txt)"
    echo "$name" >> "$out/failed.txt"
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

# List one simulation to run once every build is done
queue() {
  echo "$*" >> "$out/runs.txt"
}

for dir in dv/unit/*/; do
  unit=$(basename "$dir")
  echo "coverage build $unit"
  extra=()
  [ -f "$dir/vflags" ] && read -r -a extra <<< "$(tr '\n' ' ' < "$dir/vflags")"
  mkdir -p "$out/unit/$unit"
  verilator "${flags[@]}" -Mdir "$out/unit/$unit" -f "rtl/$unit.f" $(ls "dv/sva/${unit}_checker.sv" 2>/dev/null) \
    $(ls "$dir"*.sv "$dir"*.cpp 2>/dev/null) -CFLAGS -I"$PWD/dv/common" "${extra[@]}" -o sim > "$out/unit-$unit.log" 2>&1 || {
    echo "coverage build of $unit failed"
    exit 1
  }
  for seed in $(cat "$dir/seeds"); do
    queue "unit_${unit}_$seed" "$out/unit/$unit/sim" +seed="$seed" +verilator+rand+reset+2 +verilator+seed+"$seed"
  done
done

echo "coverage build top"
top_sources=$(ls dv/sva/*.sv dv/top/*.sv dv/top/*.cpp; ls dv/model/*.cpp | grep -v '/test_')
mkdir -p "$out/top"
read -r -a layout_params <<< "${LAYOUT_PARAMS:?the layout size parameters come from the Makefile}"
verilator "${flags[@]}" -Mdir "$out/top" -f rtl/bw_top.f $top_sources -CFLAGS -I"$PWD/dv/model" --top-module bw_top \
  "${layout_params[@]}" -o sim > "$out/top.log" 2>&1 || {
  echo "coverage build of the top level failed"
  exit 1
}
grep -v '^#' dv/top/tests.txt | while read -r name size seed rest; do
  [ "$size" = layout ] || continue
  queue "top_${name}_$seed" "$out/top/sim" +test="$name" +seed="$seed" +cases="$PWD/dv/tests/cases" \
    +verilator+rand+reset+2 +verilator+seed+"$seed" $rest
done

# Run the simulations side by side
echo "coverage: $(wc -l < "$out/runs.txt") runs on $(nproc) cores"
xargs -P "$(nproc)" -L 1 bash -c 'run "$@"' _ < "$out/runs.txt"

python3 dv/coverage/cov_report.py dv/coverage/exclusions.txt "$out"/data/*.dat | tee "$out/report.txt"
if [ -f "$out/failed.txt" ]; then
  echo "coverage: $(wc -l < "$out/failed.txt") runs failed or wrote no data"
  exit 1
fi
