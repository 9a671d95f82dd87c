source $::env(SCRIPTS_DIR)/load.tcl

# Netlists of units that were synthesized on their own are read ahead of the design, so that linking
# puts their gates under every instance of the unit. An engine linked as a timing model comes in
# through the Liberty and LEF files of the configuration instead.
if {[env_var_exists_and_non_empty SYN_LINK_NETLISTS]} {
  foreach netlist $::env(SYN_LINK_NETLISTS) {
    if {![file exists $netlist]} {
      error "netlist $netlist is missing"
    }
    read_verilog $netlist
  }
}
load_design 1_2_yosys.v 1_2_yosys.sdc

# ABC buffers the reset tree inside each module, but the net of i_rst_n itself reaches every module
# of a hierarchical run and gets its buffers only in placement. That one net is given no load, as an
# ideal clock net has none, and every path from i_rst_n is timed.
set reset_port [[ord::get_db_block] findBTerm i_rst_n]
if {$reset_port == "NULL" || [$reset_port getNet] == "NULL"} {
  error "port i_rst_n is missing or unconnected"
}
set reset_net [get_nets [[$reset_port getNet] getName]]
set_load -subtract_pin_load 0 $reset_net

# ABC buffers the nets inside each module that it maps, but not the nets between modules or between
# units synthesized on their own. One of them, the tier-1 frame control's start signal, drives the
# load input of every LFSR of the tier-1 bank (197 pins) from one inverter. The netlist is therefore
# repaired for the library's slew, capacitance and fanout limits before it is timed, as placement
# would, without wire parasitics. The reset net keeps its allowance below instead of buffers.
set_dont_touch $reset_net
repair_design
puts "reset net pins [llength [get_pins -of_objects $reset_net]]"

# The buffer tree that placement builds on that net is charged as 300 ps more input delay on
# i_rst_n: five levels of fanout 12 at about 45 ps each at the slow corner, and wire.
set reset_tree_allowance 300
set reset_input_delay [expr {0.30 * [get_property [get_clocks core_clock] period] \
  + $reset_tree_allowance}]
set_input_delay -max $reset_input_delay -clock core_clock [get_ports i_rst_n]
puts "reset input delay $reset_input_delay"

# a block that is not a platform macro is the timing model of an engine
proc is_macro {master} {
  return [string match fake* [$master getName]]
}
proc is_model {master} {
  return [expr {[$master getType] == "BLOCK" && ![is_macro $master]}]
}

set masters [dict create]
set models [dict create]
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  dict incr masters [$master getName]
  if {[is_model $master]} {
    dict set models [string map {\\ ""} [$inst getName]] [$master getName]
  }
}
puts "instances [llength [[ord::get_db_block] getInsts]]"
dict for {master count} $masters {
  if {[string match fake* $master]} {
    puts "macro $master $count"
  }
}

report_worst_slack -max -digits 1
report_tns -digits 1
report_worst_slack -min -digits 1
report_checks -corner WC -path_delay max -fields {fanout cap slew} -digits 1
report_checks -corner BC -path_delay min -digits 1
report_checks -from [get_ports i_rst_n] -corner WC -path_delay max -fields {fanout cap slew} -digits 1
report_checks -from [get_ports i_rst_n] -corner BC -path_delay min -digits 1

# every failing setup endpoint, for the summary by unit
report_checks -corner WC -path_delay max -format end -slack_max 0 -group_path_count 100000 \
  -digits 1 > $::env(REPORTS_DIR)/synth_sta_endpoints.txt

# Summary by unit: the unit of a cell or endpoint is its instance path cut after one and after
# two levels, so that the units of each tier-1 engine are listed as well as the engine.
proc unit_names {name} {
  set name [string map {\\ ""} $name]
  if {[dict exists $::models $name]} {
    return [list $name]
  }
  set parts [split $name /]
  if {[llength $parts] < 2} {
    return [list (top)]
  }
  set names [list [lindex $parts 0]]
  if {[llength $parts] > 2} {
    lappend names [join [lrange $parts 0 1] /]
  }
  return $names
}

proc get_or {values key default} {
  return [expr {[dict exists $values $key] ? [dict get $values $key] : $default}]
}

set cells [dict create]
set flops [dict create]
set macros [dict create]
set cell_area [dict create]
set macro_area [dict create]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  set name [$master getName]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  foreach unit [unit_names [$inst getName]] {
    dict incr cells $unit
    if {[string match *DFF* $name]} {
      dict incr flops $unit
    }
    if {[is_macro $master]} {
      dict lappend macros $unit $name
      dict set macro_area $unit [expr {[get_or $macro_area $unit 0] + $area}]
    } elseif {[is_model $master]} {
      dict lappend macros $unit "$name (model)"
    } else {
      dict set cell_area $unit [expr {[get_or $cell_area $unit 0] + $area}]
    }
  }
}

set all_ends $::env(REPORTS_DIR)/synth_sta_all_endpoints.txt
report_checks -corner WC -path_delay max -format end -slack_max 1e9 -group_path_count 10000000 \
  -digits 1 > $all_ends

# every line is a header of the report or an endpoint, and anything else stops the run
set worst [dict create]
set end_slacks {}
set parsed 0
set stream [open $all_ends r]
while {[gets $stream line] >= 0} {
  if {[regexp {^\s*$|^max_delay/setup group \S+$|^\s+Required Actual$|^Endpoint\s+Delay\s+Delay\s+Slack$|^-+$} \
    $line]} {
    continue
  }
  if {![regexp {^(\S+) \(\S+\)\s+-?[0-9.]+\s+-?[0-9.]+\s+(-?[0-9]+\.[0-9])\s+\((MET|VIOLATED)\)$} \
    $line -> pin slack]} {
    close $stream
    error "unparsed line in $all_ends: $line"
  }
  incr parsed
  foreach unit [unit_names [join [lrange [split $pin /] 0 end-1] /]] {
    if {![dict exists $worst $unit] || $slack < [dict get $worst $unit]} {
      dict set worst $unit $slack
    }
  }
  lappend end_slacks [string map {\\ ""} $pin] $slack
}
close $stream
if {$parsed == 0} {
  error "no endpoint could be read from $all_ends"
}

# units that the target names must be in the report
if {[env_var_exists_and_non_empty SYN_REQUIRED_UNITS]} {
  foreach unit $::env(SYN_REQUIRED_UNITS) {
    if {![dict exists $cells $unit] || ![dict exists $worst $unit]} {
      error "unit $unit has no cells or no timed endpoint in the netlist"
    }
  }
}

proc macro_text {masters} {
  set counts [dict create]
  foreach master $masters {
    dict incr counts $master
  }
  return [join [lmap {master count} $counts {format "%d %s" $count $master}] ", "]
}

# the total sums the units one level down
set top_units [lsearch -all -inline -not [dict keys $cells] */*]
set all_macros {}
set all_flops 0
set all_cell_area 0
set all_macro_area 0
foreach unit $top_units {
  lappend all_macros {*}[get_or $macros $unit {}]
  incr all_flops [get_or $flops $unit 0]
  set all_cell_area [expr {$all_cell_area + [get_or $cell_area $unit 0]}]
  set all_macro_area [expr {$all_macro_area + [get_or $macro_area $unit 0]}]
}
set all_worst [tcl::mathfunc::min {*}[dict values $worst]]

set summary [open $::env(REPORTS_DIR)/synth_units.txt w]
set row "%-48s %10s %10s %14s %14s %12s  %s"
puts $summary [format $row unit instances flops "cell area" "macro area" "worst slack" macros]
puts $summary [format $row (total) [llength [[ord::get_db_block] getInsts]] $all_flops \
  [format %.1f $all_cell_area] [format %.1f $all_macro_area] $all_worst [macro_text $all_macros]]
foreach unit [lsort [dict keys $cells]] {
  puts $summary [format $row $unit [dict get $cells $unit] [get_or $flops $unit 0] \
    [format %.1f [get_or $cell_area $unit 0]] [format %.1f [get_or $macro_area $unit 0]] \
    [get_or $worst $unit -] [macro_text [get_or $macros $unit {}]]]
}
close $summary

# Modules deeper down that the target names, by instance path. A module that synthesis flattened
# into its parent keeps the path as a prefix of its register and macro names.
# a flattened level joins its instance names with a dot, a kept one with a slash
proc in_unit {path name} {
  set prefix "[string map {. /} $path]/"
  return [string equal -length [string length $prefix] $prefix [string map {. /} $name]]
}

if {[env_var_exists_and_non_empty SYN_DETAIL_UNITS]} {
  set detail [open $::env(REPORTS_DIR)/synth_detail.txt w]
  puts $detail [format "%-48s %10s %10s %12s %10s" unit instances flops "worst slack" endpoints]
  foreach path $::env(SYN_DETAIL_UNITS) {
    set count 0
    set flop_count 0
    foreach inst [[ord::get_db_block] getInsts] {
      set name [string map {\\ ""} [$inst getName]]
      if {[in_unit $path $name]} {
        incr count
        if {[string match *DFF* [[$inst getMaster] getName]]} {
          incr flop_count
        }
      }
    }
    set ends 0
    set path_worst {}
    foreach {pin slack} $end_slacks {
      if {[in_unit $path $pin]} {
        incr ends
        if {$path_worst == {} || $slack < $path_worst} {
          set path_worst $slack
        }
      }
    }
    if {$ends == 0} {
      error "unit $path has no timed endpoint in the netlist"
    }
    puts $detail [format "%-48s %10d %10d %12s %10d" $path $count $flop_count $path_worst $ends]
  }
  close $detail
}

# the timing model of the block at each corner, read by the run of its parent
if {[env_var_exists_and_non_empty SYN_MODEL]} {
  foreach corner {WC BC} {
    write_timing_model -scene $corner -library_name $::env(DESIGN_NICKNAME)_$corner \
      -cell_name $::env(DESIGN_NAME) $::env(SYN_MODEL)_$corner.lib
  }
}
puts "endpoints read $parsed"
