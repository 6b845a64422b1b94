# Sign-off figures of one routed unit
# Writes one "name value" line per figure to the file in UNIT_FIGURES.

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]
source_step_tcl PRE UNIT_REPORT

set figures [open $::env(UNIT_FIGURES) w]

# Report setup and hold slack at each corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set slack [worst_slack -$delay -corner $corner]
    puts $figures [format "%s_%s %.2f" [string tolower $corner] $check $slack]
    report_checks -corner $corner -path_delay $delay -format end -group_path_count 5
  }
}

# Count signal nets with two or more pins and no routed wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
    puts "unrouted net [$net getName]"
  }
}
puts $figures "unrouted $unrouted"
close $figures
