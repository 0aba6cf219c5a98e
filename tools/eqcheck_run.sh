#!/usr/bin/env bash
# Equivalence of a routed netlist and the RTL of its build, in eqcheck
# Usage: tools/eqcheck_run.sh BUILD NETLIST STAGES_DIR OUT_DIR LIB..

# eqcheck refuses inputs in its working folder, so they go one folder
# below it. Only exit code 0 passes; 2 (no answer) is a failure too.

set -u

build=$1
netlist=$2
stages=$3
out_dir=$4
shift 4

fail() {
  echo "eqcheck ($build): FAILED, $1"
  exit 1
}

test -f "rtl/build_${build}.f" || fail "no file list rtl/build_${build}.f"
rm -rf "$out_dir"
mkdir -p "$out_dir/in" "$out_dir/out"

# Reference
# The macros are compared at their pins, so their models stay black boxes.
options=()
for lib in "$@"; do
  options+=(--lib "$lib")
done
for model in rtl/macros/*.sv; do
  options+=(--blackbox "$(basename "$model" .sv)")
done
gatesyn ref --top clm_top "${options[@]}" --findings "$out_dir/in/ref.found" \
  -o "$out_dir/in/ref.v" -f "rtl/build_${build}.f" > "$out_dir/ref.log" 2>&1 \
  || fail "the reference was not written, see $out_dir/ref.log"
if grep -q '^stop ' "$out_dir/in/ref.found"; then
  fail "the reference was refused, see $out_dir/in/ref.found"
fi

# An x of the RTL (a read past the end of a buffer that never happens) may
# take any value in the netlist
golden_x=free
if grep -qE '^(x|undriven|full_case|parallel_case) ' "$out_dir/in/ref.found"; then
  golden_x=dont_care
fi

cp "$netlist" "$out_dir/in/net.v"
hints=""
if [ -d "$stages" ]; then
  cp -r "$stages" "$out_dir/in/stages"
  hints="hints: ['in/stages']"
fi

quoted=$(printf "'%s', " "$@")
cat > "$out_dir/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: 'clm_top'
verilog_design2_top: 'clm_top'
liberty_files: [${quoted%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['i_clk']
$hints
report_json: 'out/report.json'
log_file: 'out/eqcheck.log'
budget_wall_s: ${EQ_TIMEOUT:-3600}
threads: ${EQ_THREADS:-2}
JOB

start=$(date +%s)
( cd "$out_dir" && timeout $(( ${EQ_TIMEOUT:-3600} + 120 )) eqcheck --config job.yaml ) \
  > "$out_dir/eqcheck.out" 2>&1
status=$?
seconds=$(( $(date +%s) - start ))
verdict=$(grep -m1 -o 'Verdict: .*' "$out_dir/eqcheck.out")
test $status = 0 || fail "exit $status after $seconds s: ${verdict:-no verdict}, see $out_dir/eqcheck.out"
echo "eqcheck ($build): PASSED in $seconds s, ${verdict%%(*}(golden_x $golden_x)"
