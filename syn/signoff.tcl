# Sign-off of a finished layout: routing, then setup and hold at each corner.
# Run through the flow's "run" target, so that its variables and loader are set.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set failures 0
proc verdict {name ok detail} {
  global failures
  if {$ok} {
    puts "PASS $name ($detail)"
  } else {
    puts "FAIL $name ($detail)"
    incr failures
  }
}

# Routing
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
verdict routed [expr {$unrouted == 0}] "$unrouted nets without wires"

set drc_report $::env(REPORTS_DIR)/5_route_drc.rpt
if {![file exists $drc_report]} {
  verdict drc 0 "no $drc_report"
} else {
  set handle [open $drc_report r]
  set violations [regexp -all -line {^violation type:} [read $handle]]
  close $handle
  verdict drc [expr {$violations == 0}] "$violations router violations"
}

# Timing on extracted parasitics
define_process_corner -ext_model_index 0 X
extract_parasitics -ext_model_file $::env(RCX_RULES)
write_spef $::env(RESULTS_DIR)/signoff.spef
read_spef $::env(RESULTS_DIR)/signoff.spef

foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set slack [worst_slack -$delay -corner $corner]
    verdict "$check:$corner" [expr {$slack >= 0}] [format "worst slack %.1f ps" $slack]
    report_checks -path_delay $delay -corner $corner -group_path_count 3 -format end
  }
}

exit [expr {$failures > 0}]
