#!/usr/bin/env bash
# Equivalence of a routed unit netlist with its RTL reference
# Usage: eq_unit.sh TOP SYNTH_DIR ROUTED_NETLIST WORK_DIR

set -euo pipefail

top=$1
synth_dir=$(realpath "$2")
routed=$(realpath "$3")
work=$4

# Stage the inputs one folder below the checker's own folder
rm -rf "$work"
mkdir -p "$work/in"
work=$(realpath "$work")
cp "$synth_dir/ref/$top.ref.v" "$synth_dir/ref/$top.ref.v.boxes" "$work/in/"
cp "$routed" "$work/in/$top.routed.v"
cp -r "$synth_dir/stages" "$work/in/stages"

# List the slow-corner cells and the macros
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
libs=()
for group in AO INVBUF OA SEQ SIMPLE; do
  for lib in "$lib_dir"/asap7sc7p5t_${group}_RVT_SS_nldm_2*.lib*; do
    libs+=("'$lib'")
  done
done
for macro in fakeram7_2048x39 fakeram7_256x256 fakeram7_64x256 fakeregfile_128x64; do
  libs+=("'$lib_dir/$macro.lib'")
done
lib_list=$(IFS=,; echo "${libs[*]}")

# Let an x of the reference take any value where its findings name one
golden_x=free
if grep -qE '^(x|undriven|full_case|parallel_case) ' "$synth_dir/ref/$top.found"; then
  golden_x=dont_care
fi

# Compare from the end of a reset where the unit has one; a RAM wrapper has none
reset_lines=""
if grep -qE '^\s*input\s+(wire\s+)?rst_n\b' "$synth_dir/ref/$top.ref.v"; then
  reset_lines=$'reset: {rst_n: 0}\nreset_cycles: 2'
fi

# Write the job
cat > "$work/job.yaml" <<JOB
input_paths:
  - ['in/$top.ref.v', 'in/$top.ref.v.boxes']
  - ['in/$top.routed.v', 'in/$top.ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$lib_list]
mode: replace
golden_x: $golden_x
$reset_lines
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
budget_wall_s: ${EQ_BUDGET_S:-1800}
report_json: 'report.json'
JOB

echo "equivalence $top: routed netlist against the RTL reference"
cd "$work"
set +e
eqcheck --config job.yaml > eq.log 2>&1
status=$?
set -e
tail -5 eq.log
echo "equivalence $top: exit $status"
exit $status
