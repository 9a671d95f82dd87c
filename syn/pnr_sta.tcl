source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  error "parasitics $spef are missing"
}
read_spef $spef
set_propagated_clock [all_clocks]

# worst slack of one corner, in ps
proc worst_slack {corner min_max} {
  set paths [find_timing_paths -corner $corner -path_delay $min_max -group_path_count 1 \
    -sort_by_slack]
  if {[llength $paths] == 0} {
    error "no timed path at corner $corner ($min_max)"
  }
  set worst {}
  foreach path $paths {
    set slack [sta::time_sta_ui [$path slack]]
    if {$worst == {} || $slack < $worst} {
      set worst $slack
    }
  }
  return $worst
}

proc failing_endpoints {corner min_max} {
  set paths [find_timing_paths -corner $corner -path_delay $min_max -slack_max 0 \
    -group_path_count 100000 -endpoint_path_count 1]
  return [llength $paths]
}

# cells and macros
set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set cells 0
set macros 0
set unplaced 0
set macro_area 0.0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] == "CORE_WELLTAP"} {
    continue
  }
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
    if {[lsearch -exact {PLACED FIRM LOCKED COVER} [$inst getPlacementStatus]] < 0} {
      incr unplaced
    }
  } else {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]

set power [sta::design_power [sta::find_scene WC]]

# signal nets of two or more pins that the router left without a wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net isConnectedByAbutment]} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] == "NULL"} {
    incr unrouted
  }
}

# A net with an open is a driver whose extracted network misses some of its loads, and a net that
# was not extracted at all has no network. A driver without loads (an unused input bit or macro
# output, or a clock tree's dummy load) has nothing to extract and is not counted.
proc annotation_count {text kind} {
  if {![regexp "Found (\\d+) $kind drivers\\." $text -> count]} {
    error "no count of $kind drivers in the parasitic annotation report"
  }
  return $count
}
proc annotation_drivers {text kind} {
  set drivers {}
  set listing 0
  foreach line [split $text "\n"] {
    if {[regexp "^Found \\d+ (.*) drivers\\.$" $line -> found]} {
      set listing [expr {$found == $kind}]
    } elseif {$listing && [string trim $line] != ""} {
      lappend drivers [string trim $line]
    }
  }
  return $drivers
}
proc has_loads {name} {
  set driver [get_pins -quiet $name]
  if {[llength $driver] == 1} {
    set net [get_nets -quiet -of_objects $driver]
  } elseif {[llength [get_ports -quiet $name]] == 1} {
    set net [get_nets -quiet $name]
  } else {
    return 1
  }
  if {[llength $net] == 0} {
    return 0
  }
  set loads [concat [get_pins -quiet -of_objects $net -filter "direction == input"] \
    [get_ports -quiet -of_objects $net -filter "direction == output"]]
  return [expr {[llength $loads] > 0}]
}
sta::redirect_string_begin
report_parasitic_annotation -report_unannotated
set annotation [sta::redirect_string_end]
set unannotated [annotation_drivers $annotation unannotated]
if {[llength $unannotated] != [annotation_count $annotation unannotated]} {
  error "the unannotated drivers listed do not match their count"
}
set unextracted 0
foreach name $unannotated {
  if {[has_loads $name]} {
    incr unextracted
  }
}
puts "unannotated drivers [llength $unannotated], with loads $unextracted"
set opens [annotation_count $annotation "partially unannotated"]

set summary [open $::env(REPORTS_DIR)/pnr_summary.txt w]
puts $summary [format "instances %d" $cells]
puts $summary [format "macros %d" $macros]
puts $summary [format "unplaced macros %d" $unplaced]
puts $summary [format "cell area %.1f" $cell_area]
puts $summary [format "macro area %.1f" $macro_area]
puts $summary [format "core area %.1f" $core_area]
puts $summary [format "utilization %.1f" [expr {100.0 * [rsz::utilization]}]]
puts $summary [format "setup WC %.1f" [worst_slack WC max]]
puts $summary [format "setup WC failing %d" [failing_endpoints WC max]]
puts $summary [format "hold BC %.1f" [worst_slack BC min]]
puts $summary [format "hold BC failing %d" [failing_endpoints BC min]]
puts $summary [format "setup BC %.1f" [worst_slack BC max]]
puts $summary [format "hold WC %.1f" [worst_slack WC min]]
puts $summary [format "power WC %.3f" [expr {1e3 * [lindex $power 3]}]]
puts $summary [format "unrouted nets %d" $unrouted]
puts $summary [format "unextracted nets %d" $unextracted]
puts $summary [format "open nets %d" $opens]
close $summary

report_checks -corner WC -path_delay max -fields {fanout cap slew} -digits 1
report_checks -corner BC -path_delay min -digits 1
