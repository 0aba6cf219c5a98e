# Synthesis of one top, with timing reports
# Usage: gatesyn tools/synth.tcl TOP FILE_LIST OUT_DIR SDC LIB..

# The Liberty files are read in the order given, and the first one sets the
# time unit. The macros' files (in ns) must therefore come last.

lassign $argv top file_list out_dir sdc
set libs [lrange $argv 4 end]

# File list
# Macro simulation models are skipped, because the macros come from their
# Liberty files.
proc read_file_list {path defines_var files_var} {
  upvar $defines_var defines $files_var files
  set channel [open $path r]
  set text [read $channel]
  close $channel
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    regsub {#.*$} $line {} line
    set line [string trim $line]
    if {$line eq ""} {
      continue
    }
    if {[regexp {^\+define\+(.+)$} $line -> definition]} {
      foreach item [split $definition +] {
        if {$item ne ""} {
          lappend defines $item
        }
      }
    } elseif {[regexp {^-f\s+(\S+)$} $line -> nested]} {
      read_file_list $nested defines files
    } elseif {[string match -* $line] || [string match +* $line]} {
      error "synth.tcl: $path: option not understood: $line"
    } elseif {[string match rtl/macros/* $line]} {
      continue
    } else {
      lappend files $line
    }
  }
}

set defines {}
set files {}
read_file_list $file_list defines files

# Libraries and design
set_thread_count [expr {[info exists env(SYNTH_THREADS)] ? $env(SYNTH_THREADS) : 2}]
read_liberty {*}$libs
set_dont_use -quiet {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_design_rules -same_polarity

set define_options {}
foreach definition $defines {
  lappend define_options -define $definition
}
read_rtl -top $top {*}$define_options {*}$files
read_sdc $sdc

# The stages guide the equivalence check of the netlist
if {[info exists env(SYNTH_STAGES)]} {
  synthesize -stages $env(SYNTH_STAGES)
} else {
  synthesize
}

# Results
report_results > $out_dir/results.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_checks -path_count 200 -format end > $out_dir/endpoints.txt
report_checks -path_count 12 > $out_dir/paths.txt
report_checks -path_count 12 -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  > $out_dir/paths_reg2reg.txt
report_cell_usage -flat > $out_dir/cells.txt
report_memories > $out_dir/memories.txt
write_netlist $out_dir/$top.v
