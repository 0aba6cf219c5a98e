#!/usr/bin/env bash
# Synthesis of one top, then a summary of its reports
# Usage: tools/synth_run.sh TOP BUILD OUT_DIR SDC LIB..

# A missed clock is printed as MISSED and still exits 0. Only a failed run
# or a report that is missing or cannot be read gives a non-zero status.

set -u

top=$1
build=$2
out_dir=$3
sdc=$4
shift 4

file_list=rtl/build_${build}.f
summary=$out_dir/summary.txt

fail() {
  mkdir -p "$out_dir"
  echo "$top ($build): FAILED, $1" | tee "$summary"
  exit 1
}

test -f "$file_list" || fail "no file list $file_list"
rm -rf "$out_dir"
mkdir -p "$out_dir"

start=$(date +%s)
gatesyn tools/synth.tcl "$top" "$file_list" "$out_dir" "$sdc" "$@" \
  > "$out_dir/synth.log" 2>&1
status=$?
seconds=$(( $(date +%s) - start ))
test $status = 0 || fail "synthesis exited with $status, see $out_dir/synth.log"
if grep -q '^Warning: \[SDC-' "$out_dir/synth.log"; then
  fail "a constraint was not applied, see the SDC warnings in $out_dir/synth.log"
fi

# Figures of the run
results=$out_dir/results.txt
for report in results estimate endpoints paths paths_reg2reg cells; do
  test -s "$out_dir/$report.txt" || fail "report $report.txt is missing or empty"
done
cells=$(awk '$1 == "cells" { print $2 }' "$results")
registers=$(awk '$1 == "registers" { print $2 }' "$results")
area=$(awk '$1 == "area" { print $2 }' "$results")
ideal=$(awk '$1 == "worst" && $2 == "slack" { print $3 }' "$results")
tns=$(awk '$1 == "total" && $2 == "negative" { print $4 }' "$results")
number='^-?[0-9]+(\.[0-9]+)?$'
for value in "$cells" "$registers" "$area" "$ideal" "$tns"; do
  [[ $value =~ $number ]] || fail "results.txt could not be read (value '$value')"
done

# The estimate with wires, clock tree and port buffers
estimate_line=$(grep -m1 '\[FLOW-040\]' "$out_dir/synth.log")
if [[ $estimate_line =~ met\ with\ ([0-9.]+)\ ps\ to\ spare ]]; then
  estimate=${BASH_REMATCH[1]}
elif [[ $estimate_line =~ missed\ by\ ([0-9.]+)\ ps ]]; then
  estimate=-${BASH_REMATCH[1]}
else
  fail "no slack in the FLOW-040 note of synth.log"
fi

# Hold at the fast corner, timed by laypnr with ideal clocks and no wires
HOLD_TOP=$top HOLD_NETLIST=$out_dir/$top.v HOLD_SDC=$sdc HOLD_DIR=$out_dir \
  laypnr -exit tools/hold.tcl > "$out_dir/hold.log" 2>&1 \
  || fail "hold timing failed, see $out_dir/hold.log"
test -s "$out_dir/hold_paths.txt" || fail "report hold_paths.txt is missing or empty"
hold=$(awk '$1 == "worst" && $2 == "slack" && $3 == "min" { print $4 }' "$out_dir/hold.txt")
hold_tns=$(awk '$1 == "tns" && $2 == "min" { print $3 }' "$out_dir/hold.txt")
for value in "$hold" "$hold_tns"; do
  [[ $value =~ $number ]] || fail "hold.txt could not be read (value '$value')"
done
hold_verdict=met
awk -v a="$hold" 'BEGIN { exit !(a < 0) }' && hold_verdict="short, left to the layout's hold repair"

# Worst paths of the ideal-clock timing, as start, end, logic cells, slack
worst_path() {
  awk '
    /^Startpoint / { start = $2; sub(/,$/, "", start) }
    / -> / && start != "" { depth++ }
    /arrival at / { end = $4 }
    /slack \((met|violated)\)/ {
      if (start ~ /\//) depth--
      print start " -> " end ", " depth " logic cells, slack " $1 " ps"
      exit
    }
  ' "$1"
}
worst=$(worst_path "$out_dir/paths.txt")
test -n "$worst" || fail "paths.txt holds no timed path"
worst_reg=$(worst_path "$out_dir/paths_reg2reg.txt")
test -n "$worst_reg" || worst_reg="no path between registers"

verdict=met
awk -v a="$estimate" -v b="$ideal" 'BEGIN { exit !(a < 0 || b < 0) }' && verdict=MISSED

{
  printf '%s (%s): %s, estimate slack %s ps, ideal-clock slack %s ps, TNS %s ps\n' \
    "$top" "$build" "$verdict" "$estimate" "$ideal" "$tns"
  printf '  hold at the fast corner: %s, slack %s ps, TNS %s ps (ideal clock, no wires)\n' \
    "$hold_verdict" "$hold" "$hold_tns"
  printf '  cells %s, registers %s, area %s um2, %s s\n' \
    "$cells" "$registers" "$area" "$seconds"
  printf '  worst path %s\n' "$worst"
  printf '  worst register path %s\n' "$worst_reg"
} | tee "$summary"
