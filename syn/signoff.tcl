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
if {[file exists $::env(RESULTS_DIR)/6_final.spef]} {
  read_spef $::env(RESULTS_DIR)/6_final.spef
} else {
  estimate_parasitics -global_routing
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

# Count the router's remaining violations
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
}
puts "signoff: router DRC violations $violations"

# Report setup and hold at each corner
set passed [expr {$unrouted == 0 && $violations == 0}]
foreach corner $corners {
  set setup [worst_slack -corner $corner -max]
  set hold [worst_slack -corner $corner -min]
  puts [format "signoff: corner %s setup slack %.1f ps, hold slack %.1f ps" $corner $setup $hold]
  if {$setup < 0 || $hold < 0} {
    set passed 0
  }
  report_checks -corner $corner -path_delay max -group_path_count 5 -format full_clock_expanded \
    > $::env(REPORTS_DIR)/signoff_${corner}_setup.rpt
  report_checks -corner $corner -path_delay min -group_path_count 5 \
    > $::env(REPORTS_DIR)/signoff_${corner}_hold.rpt
}
# List the worst paths between flops of the block at the slow corner
set internal_paths [find_timing_paths -from [all_registers] -to [all_registers] -path_delay max \
  -corner WC -group_path_count 5 -endpoint_path_count 1 -sort_by_slack]
foreach path_end $internal_paths {
  puts [format "signoff: internal path slack %s ps from %s to %s" \
    [sta::format_time [$path_end slack] 1] [get_full_name [$path_end startpoint]] \
    [get_full_name [$path_end endpoint]]]
}
report_checks -from [all_registers] -to [all_registers] -corner WC -path_delay max \
  -group_path_count 5 > $::env(REPORTS_DIR)/signoff_WC_internal.rpt

report_check_types -max_slew -max_capacitance -violators > $::env(REPORTS_DIR)/signoff_design_rules.rpt

if {$passed} {
  puts "signoff: $::env(DESIGN_NAME) PASS"
} else {
  puts "signoff: $::env(DESIGN_NAME) FAIL"
}
