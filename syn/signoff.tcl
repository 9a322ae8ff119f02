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

# Port budgets
# Every port but the clock needs a minimum and a maximum delay of its own. The
# constraints are read back as written out, one line per port and bound.
write_sdc $::env(RESULTS_DIR)/signoff.sdc
set handle [open $::env(RESULTS_DIR)/signoff.sdc r]
set sdc_text [read $handle]
close $handle
set budgets [dict create]
foreach {-> kind value bound port} [regexp -all -inline -line \
  {^set_(input|output)_delay (-?[0-9.]+) .*-(min|max) .*\[get_ports \{([^\}]+)\}\]$} $sdc_text] {
  dict set budgets $kind,$port,$bound $value
}
set clock_ports {}
foreach clock [get_clocks *] {
  foreach source [get_property $clock sources] {
    lappend clock_ports [get_full_name $source]
  }
}
set missing {}
foreach kind {input output} {
  foreach port [get_ports -quiet *] {
    set name [get_full_name $port]
    if {[get_property $port direction] ne $kind || $name in $clock_ports} {
      continue
    }
    if {![dict exists $budgets $kind,$name,min] || ![dict exists $budgets $kind,$name,max]
        || [dict get $budgets $kind,$name,min] == [dict get $budgets $kind,$name,max]} {
      lappend missing $name
    }
  }
}
verdict ports [expr {[llength $missing] == 0 && [dict size $budgets] > 0}] \
  "[expr {[dict size $budgets] / 2}] ports with a minimum and a maximum delay, [llength $missing] without: [lrange $missing 0 4]"

# Size
set block [ord::get_db_block]
set cells 0
set cell_area 0.0
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getType] in {CORE_SPACER CORE_WELLTAP CORE_ANTENNACELL} || [string match DECAP* [$master getName]]} {
    continue
  }
  incr cells
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
puts [format "Layout: %d cells and macros, %.1f um2 of cells in a core of %.1f um2, utilization %.1f%%" \
  $cells $cell_area $core_area [expr {100.0 * $cell_area / $core_area}]]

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
