# Routed block sign-off figures

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set corners $::env(IJ2_CORNERS)

# Check that every corner is timed in a mode of its own, with its clocks propagated
if {[llength [get_scenes]] != [llength $corners]} {
  error "the design has the scenes {[lmap scene [get_scenes] {get_name $scene}]}, not {$corners}"
}
foreach corner $corners {
  set scenes [lmap scene [get_scenes -modes $corner] {get_name $scene}]
  if {$scenes ne [list $corner]} {
    error "mode $corner holds the scenes {$scenes}, not $corner alone"
  }
  set_mode $corner
  set_propagated_clock [all_clocks]
}
set_scene [lindex $corners 0]
set failures {}

# Time with the extracted parasitics. Without them the figures come from the estimate, and the
# block fails, because the estimate is no sign-off.
if {[file exists $::env(RESULTS_DIR)/6_final.spef]} {
  read_spef $::env(RESULTS_DIR)/6_final.spef
} else {
  estimate_parasitics -global_routing
  lappend failures "no extracted parasitics (6_final.spef)"
}
set block [ord::get_db_block]

# Count cells and their area, leaving out taps and fill
set logic_cells 0
set macros 0
set cell_area 0.0
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macros
    set cell_area [expr {$cell_area + $area}]
  } elseif {![$master isFiller] && [$master getType] ni {CORE_WELLTAP ENDCAP}
            && ![string match "TAPCELL*" [$master getName]]} {
    incr logic_cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set voted_copies 0
foreach inst [$block getInsts] {
  if {[regexp {copy_[abc]_q} [$inst getName]] && [[$inst getMaster] isSequential]} {
    incr voted_copies
  }
}
set die [$block getDieArea]
set die_area [expr {double([$die dx]) * [$die dy] / $dbu / $dbu}]
puts [format "signoff: cells %d, macros %d, cell area %.1f um2, die %.1f um2" \
  $logic_cells $macros $cell_area $die_area]
puts "signoff: voted copy flops $voted_copies"

# Find signal nets with pins left unwired
set routed 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}
puts "signoff: routed signal nets $routed"
puts "signoff: unrouted signal nets $unrouted"
if {$unrouted != 0} {
  lappend failures "$unrouted signal nets unrouted"
}
if {$routed == 0} {
  lappend failures "no routed signal net"
}

# Count the violations of the router's final report
set violations 0
set drc_report $::env(REPORTS_DIR)/5_route_drc.rpt
if {[file exists $drc_report]} {
  set handle [open $drc_report r]
  foreach line [split [read $handle] "\n"] {
    if {[string match "violation type*" [string trim $line]]} {
      incr violations
    }
  }
  close $handle
  puts "signoff: router DRC violations $violations"
  if {$violations != 0} {
    lappend failures "$violations router DRC violations"
  }
} else {
  lappend failures "no router DRC report (5_route_drc.rpt)"
}

# Take the router's own count from the route step's metrics too, because the report holds a
# sample of at most 20,000 violations and an empty report looks the same as a clean route.
set route_metrics $::env(LOG_DIR)/5_2_route.json
set route_count ""
if {[file exists $route_metrics]} {
  set handle [open $route_metrics r]
  regexp {"detailedroute__route__drc_errors"\s*:\s*([0-9]+)} [read $handle] -> route_count
  close $handle
}
if {$route_count eq ""} {
  lappend failures "no final DRC count in $route_metrics"
} else {
  puts "signoff: router DRC violations in the route metrics $route_count"
  if {$route_count != 0} {
    lappend failures "$route_count router DRC violations in the route metrics"
  }
}

# Check that every port has a delay and every endpoint is timed
set constraint_report $::env(REPORTS_DIR)/signoff_constraints.rpt
if {[check_setup -verbose -no_input_delay -no_output_delay -unconstrained_endpoints \
      > $constraint_report]} {
  puts "signoff: every port has a delay and every endpoint is constrained"
} else {
  lappend failures "ports without a delay or unconstrained endpoints, see $constraint_report"
}

# Find the ports that lack a minimum or a maximum delay in the constraints as loaded. The check
# above passes a port with only one of the two, so the written constraints are read back.
set written_sdc $::env(REPORTS_DIR)/signoff_constraints.sdc
write_sdc $written_sdc
set port_delays [dict create]
set handle [open $written_sdc r]
foreach line [split [read $handle] "\n"] {
  if {![regexp {^set_(input|output)_delay\s} $line]
      || ![regexp {\[get_ports \{([^\}]*)\}\]} $line -> names]} {
    continue
  }
  set kinds {min max}
  if {[regexp {\s-min(\s|$)} $line]} {
    set kinds min
  } elseif {[regexp {\s-max(\s|$)} $line]} {
    set kinds max
  }
  foreach name $names {
    foreach kind $kinds {
      dict set port_delays $name $kind 1
    }
  }
}
close $handle
set clock_ports {}
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] {
    lappend clock_ports [get_full_name $source]
  }
}
set missing_delays {}
foreach port [concat [all_inputs] [all_outputs]] {
  set name [get_full_name $port]
  if {$name in $clock_ports} {
    continue
  }
  foreach kind {min max} {
    if {![dict exists $port_delays $name $kind]} {
      lappend missing_delays "$name $kind"
    }
  }
}
puts "signoff: port delays missing [llength $missing_delays]"
if {[llength $missing_delays] > 0} {
  lappend failures "ports without a minimum or maximum delay: [lrange $missing_delays 0 9]"
}

# Require the slow and the fast corner
foreach corner {WC BC} {
  if {$corner ni $corners} {
    lappend failures "corner $corner is not in IJ2_CORNERS ($corners)"
  }
}

# Report setup and hold at each corner. A slack that is no finite number, as when the corner
# times no path, fails the block.
foreach corner $corners {
  set setup ""
  set hold ""
  catch {set setup [worst_slack -corner $corner -max]}
  catch {set hold [worst_slack -corner $corner -min]}
  foreach {check slack} [list setup $setup hold $hold] {
    if {![string is double -strict $slack] || abs($slack) >= 1e20} {
      lappend failures "corner $corner $check slack is no finite number ($slack)"
    } elseif {$slack < 0} {
      lappend failures "corner $corner $check slack negative"
    }
  }
  if {![string is double -strict $setup] || ![string is double -strict $hold]} {
    puts "signoff: corner $corner setup slack $setup, hold slack $hold"
    continue
  }
  puts [format "signoff: corner %s setup slack %.1f ps, hold slack %.1f ps" $corner $setup $hold]
  report_checks -corner $corner -path_delay max -group_path_count 5 -format full_clock_expanded \
    > $::env(REPORTS_DIR)/signoff_${corner}_setup.rpt
  report_checks -corner $corner -path_delay min -group_path_count 5 \
    > $::env(REPORTS_DIR)/signoff_${corner}_hold.rpt
}

# List the worst paths between flops of the block at the slow corner
if {"WC" in $corners} {
  set internal_paths [find_timing_paths -from [all_registers] -to [all_registers] -path_delay max \
    -corner WC -group_path_count 5 -endpoint_path_count 1 -sort_by_slack]
  foreach path_end $internal_paths {
    puts [format "signoff: internal path slack %s ps from %s to %s" \
      [sta::format_time [$path_end slack] 1] [get_full_name [$path_end startpoint]] \
      [get_full_name [$path_end endpoint]]]
  }
  report_checks -from [all_registers] -to [all_registers] -corner WC -path_delay max \
    -group_path_count 5 > $::env(REPORTS_DIR)/signoff_WC_internal.rpt
}

report_check_types -max_slew -max_capacitance -violators > $::env(REPORTS_DIR)/signoff_design_rules.rpt

foreach failure $failures {
  puts "signoff: failed: $failure"
}
if {[llength $failures] == 0} {
  puts "signoff: $::env(DESIGN_NAME) PASS"
} else {
  puts "signoff: $::env(DESIGN_NAME) FAIL"
}
