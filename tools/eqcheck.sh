#!/usr/bin/env bash
# Equivalence of a synthesized or routed netlist against its RTL
# Usage: eqcheck.sh TOP RUN_DIR FILE_LIST NETLIST STAGES_DIR BUDGET_S LIBERTY...
# EQUIV_THREADS, if set, limits the threads of the check.
set -euo pipefail

top=$1
run_dir=$2
file_list=$3
netlist=$4
stages=$5
budget=$6
shift 6
libs=("$@")

# eqcheck refuses inputs in its working folder and paths through symbolic
# links, so the inputs are copied one folder below a resolved run folder.
rm -rf "$run_dir"
mkdir -p "$run_dir/in"
run_dir=$(realpath "$run_dir")
cp "$netlist" "$run_dir/in/net.v"
cp -r "$stages" "$run_dir/in/stages"

# Reference from the RTL, read as synthesis reads it
lib_args=()
for lib in "${libs[@]}"; do
  lib_args+=(--lib "$lib")
done
gatesyn ref --top "$top" -D SYNTHESIS=1 --ignore-assertions "${lib_args[@]}" \
  --findings "$run_dir/in/findings.txt" -o "$run_dir/in/ref.v" -f "$file_list"

# An x that the reference keeps (a case with no match, a read past the end
# of an array) is something synthesis may fill with any value. Under
# golden_x: free the netlist would have to match every value of it, which
# left opf without an answer, so the x is taken as don't care, but only when
# the findings name one, and the log lists them.
golden_x=free
if grep -Eq '^(x|undriven|full_case|parallel_case) ' "$run_dir/in/findings.txt"; then
  golden_x=dont_care
  echo "reference findings that need golden_x: dont_care:"
  grep -E '^(x|undriven|full_case|parallel_case) ' "$run_dir/in/findings.txt"
fi

lib_list=$(printf "'%s', " "${libs[@]}")
cat > "$run_dir/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
budget_wall_s: $budget
report_json: 'report.json'
JOB
if [ -n "${EQUIV_THREADS:-}" ]; then
  echo "threads: $EQUIV_THREADS" >> "$run_dir/job.yaml"
fi

# Only exit 0 is a proof; 2 (no answer) fails as well.
cd "$run_dir"
eqcheck --config job.yaml
