# Hold of a synthesized netlist at the fast corner, clocks ideal and wires
# left out, run by laypnr -exit
# Inputs come from the environment: HOLD_TOP, HOLD_NETLIST, HOLD_SDC,
# HOLD_LIBS and HOLD_DIR.

foreach lib $::env(HOLD_LIBS) {
  read_liberty $lib
}
read_verilog $::env(HOLD_NETLIST)
link_design $::env(HOLD_TOP)
read_sdc $::env(HOLD_SDC)

set out_dir $::env(HOLD_DIR)
report_worst_slack -min -digits 2 > $out_dir/hold.txt
report_tns -min -digits 2 >> $out_dir/hold.txt
report_checks -path_delay min -group_path_count 12 > $out_dir/hold_paths.txt
