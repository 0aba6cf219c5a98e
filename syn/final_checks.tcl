# Figures of the pass criteria, after the final report has read the parasitics

set checks_file [open $::env(REPORTS_DIR)/6_checks.rpt w]

# Signal nets without wires
set signal_nets 0
set unrouted_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted_nets
    if {$unrouted_nets <= 20} {
      puts "unrouted net [$net getName]"
    }
  }
}
puts $checks_file "signal_nets $signal_nets"
puts $checks_file "unrouted_nets $unrouted_nets"

# Setup and hold at each corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set slack [worst_slack -$delay -corner $corner]
    set tns [total_negative_slack -$delay -corner $corner]
    puts $checks_file [format "%s_slack %s %.2f" $check $corner $slack]
    puts $checks_file [format "%s_tns %s %.2f" $check $corner $tns]
  }
}

close $checks_file
