# gatesyn script: synthesize one build at the slow ASAP7 corner and report it
# Usage: gatesyn tools/synth.tcl NAME TOP FILELIST SDC OUTDIR [PARAM=VALUE ..]

lassign $argv build top filelist sdc outdir
set parameters [lrange $argv 5 end]
if {$outdir eq ""} {
  puts stderr "usage: gatesyn tools/synth.tcl NAME TOP FILELIST SDC OUTDIR \[PARAM=VALUE ..\]"
  exit 2
}
file mkdir $outdir

# File list reader: sources, +incdir+, nested -f, // comments
proc read_filelist {path sources_var includes_var} {
  upvar $sources_var sources $includes_var includes
  set handle [open $path r]
  set text [read $handle]
  close $handle
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    foreach word $line {
      if {[string match "+incdir+*" $word]} {
        foreach dir [split [string range $word 8 end] +] {
          if {$dir ne ""} {
            lappend includes $dir
          }
        }
      } elseif {$word eq "-f" || $word eq "-F"} {
        set nested 1
      } elseif {[info exists nested]} {
        unset nested
        read_filelist $word sources includes
      } else {
        lappend sources $word
      }
    }
  }
}

set sources {}
set includes {}
read_filelist $filelist sources includes

# Libraries
# Standard cells first, since the first library sets the time unit (ps).
set platform $::env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM
read_liberty [list \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz]
read_liberty [glob $lib_dir/fakeregfile_*.lib]
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
read_lef [list $platform/lef/asap7_tech_1x_201209.lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef]
flow_source $platform/setRC.tcl

# Design
set_design_rules -same_polarity
set_reset_inputs rst_ni

# The release store's next-pointer array (512 x 9 bits) is a flop array on
# purpose, because it needs three write and two read ports that no macro has.
# Every array over 4,096 bits that goes through the RAM wrapper becomes macros.
set_memory_limit 4608
set_thread_count $::env(THREADS)
set rtl_options [list -top $top -define SYNTHESIS -define KSC_ASAP7_MACROS]
foreach dir $includes {
  lappend rtl_options -include $dir
}
foreach parameter $parameters {
  lappend rtl_options -parameter $parameter
}
read_rtl {*}$rtl_options $sources
write_reference -findings $outdir/findings.txt $outdir/reference.v
read_sdc $sdc

synthesize -stages $outdir/stages

# Results
report_results > $outdir/results.txt
report_cell_usage > $outdir/cells.txt
report_memories > $outdir/memories.txt
report_estimate -path_count 20 > $outdir/estimate.txt
report_checks -path_count 10 -digits 1 > $outdir/paths.txt
report_checks -path_count 100000 -format end -digits 1 > $outdir/endpoints.txt
write_netlist $outdir/netlist.v

# Summary
proc file_text {path} {
  set handle [open $path r]
  set text [read $handle]
  close $handle
  return $text
}

# Unit of a register: its first two instance levels
proc unit_of {name} {
  set levels {}
  foreach part [lrange [split [string trimleft $name \\] .] 0 end-1] {
    if {[string match u_* $part] && [llength $levels] < 2} {
      lappend levels $part
    }
  }
  if {$levels eq {}} {
    return top
  }
  return [join $levels .]
}

proc point_of {pin} {
  regsub {\$_[A-Z0-9_]+_/[A-Z]+$} $pin {} pin
  regsub {/[A-Za-z_]+$} $pin {} pin
  return $pin
}

foreach {key value} [file_text $outdir/results.txt] {
  if {$key in {cells registers area}} {
    set result($key) $value
  }
}
if {![regexp {worst slack (\S+)} [file_text $outdir/results.txt] -> ideal_slack]} {
  puts stderr "synth: no worst slack in results.txt"
  exit 1
}
set estimate_slack {}
foreach {-> slack} [regexp -all -inline {slack (-?[0-9.]+)\n} [file_text $outdir/estimate.txt]] {
  if {$estimate_slack eq {} || $slack < $estimate_slack} {
    set estimate_slack $slack
  }
}
set macros [regexp -all {fakeregfile_\w+ \\} [file_text $outdir/netlist.v]]

set paths {}
foreach line [split [file_text $outdir/paths.txt] \n] {
  if {[regexp {^Endpoint (\S+), slack (\S+)} $line -> endpoint slack]} {
    lappend paths [list $slack $endpoint]
  } elseif {[regexp {^Startpoint (\S+),} $line -> startpoint]} {
    lset paths end [linsert [lindex $paths end] 1 $startpoint 0]
  } elseif {[string match {* -> *} $line] && $paths ne {}} {
    lset paths end 2 [expr {[lindex $paths end 2] + 1}]
  }
}

set worst_by_unit [dict create]
foreach line [split [file_text $outdir/endpoints.txt] \n] {
  if {[regexp {^Endpoint (\S+), slack (\S+), from (\S+)} $line -> endpoint slack startpoint]} {
    set unit [unit_of [point_of $endpoint]]
    if {![dict exists $worst_by_unit $unit]} {
      dict set worst_by_unit $unit [list $slack [point_of $startpoint] [point_of $endpoint]]
    }
  }
}

# Registers and macros of each unit, from the instance names of the netlist
set unit_registers [dict create]
set unit_macros [dict create]
set counted_registers 0
foreach {-> cell instance} [regexp -all -inline -line \
    {^\s+((?:DFF|DHL|DLL|fakeregfile_)\S*)\s+\\?(\S+)\s+\($} [file_text $outdir/netlist.v]] {
  set unit [unit_of $instance]
  dict incr unit_registers $unit 0
  dict incr unit_macros $unit 0
  if {[string match fakeregfile_* $cell]} {
    dict incr unit_macros $unit
  } else {
    dict incr unit_registers $unit
    incr counted_registers
  }
}
if {$counted_registers != $result(registers)} {
  puts stderr "synth: $counted_registers registers by name, $result(registers) by the report"
  exit 1
}

set summary [open $outdir/summary.txt w]
puts $summary "Build $build ([string trim "$top $parameters"]), ASAP7 RVT slow corner (SS, 0.63 V, 100 C), clock 2780 ps"
puts $summary [format "  cells %s, registers %s, macros %d, area %s um2" \
  $result(cells) $result(registers) $macros $result(area)]
puts $summary [format "  worst setup slack %s ps by the layout estimate, %s ps with ideal clock and fan-out wires" \
  $estimate_slack $ideal_slack]
puts $summary "  Worst paths by the layout estimate"
foreach {-> from to slack} [regexp -all -inline {Path from (\S+) to (\S+): [^\n]*slack (-?[0-9.]+)\n} [file_text $outdir/estimate.txt]] {
  puts $summary [format "    %8.1f  %-24s %s -> %s" $slack [unit_of [point_of $to]] [point_of $from] [point_of $to]]
}
puts $summary "  Ten worst endpoints (ideal clock)"
puts $summary [format "    %8s %6s  %-24s %s" slack levels unit "startpoint -> endpoint"]
foreach path $paths {
  lassign $path slack startpoint levels endpoint
  set startpoint [point_of $startpoint]
  set endpoint [point_of $endpoint]
  puts $summary [format "    %8s %6d  %-24s %s -> %s" $slack [expr {$levels - 1}] [unit_of $endpoint] $startpoint $endpoint]
}
puts $summary "  Worst endpoint of each unit among the 100000 worst (ideal clock)"
dict for {unit path} $worst_by_unit {
  lassign $path slack startpoint endpoint
  puts $summary [format "    %8s  %-24s %s -> %s" $slack $unit $startpoint $endpoint]
}
puts $summary "  Registers and macros of each unit"
puts $summary [format "    %-24s %9s %6s" unit registers macros]
foreach unit [lsort [dict keys $unit_registers]] {
  puts $summary [format "    %-24s %9d %6d" $unit [dict get $unit_registers $unit] [dict get $unit_macros $unit]]
}
close $summary
