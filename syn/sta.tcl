source $::env(SCRIPTS_DIR)/load.tcl

# Netlists of blocks that were synthesized on their own (the tier-1 engine of make synth) are read
# ahead of the design, so that linking puts their gates under every instance of the block.
if {[env_var_exists_and_non_empty SYN_LINK_NETLISTS]} {
  foreach netlist $::env(SYN_LINK_NETLISTS) {
    if {![file exists $netlist]} {
      error "netlist $netlist is missing"
    }
    read_verilog $netlist
  }
}
load_design 1_2_yosys.v 1_2_yosys.sdc

# the reset tree is only buffered in placement, so its paths are left out until then
set_false_path -from [get_ports i_rst_n]

set masters [dict create]
foreach inst [[ord::get_db_block] getInsts] {
  dict incr masters [[$inst getMaster] getName]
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

# every failing setup endpoint, for the summary by unit
report_checks -corner WC -path_delay max -format end -slack_max 0 -group_path_count 100000 \
  -digits 1 > $::env(REPORTS_DIR)/synth_sta_endpoints.txt

# Summary by unit: the unit of a cell or endpoint is its instance path cut after one and after
# two levels, so that the units of each tier-1 engine are listed as well as the engine.
proc unit_names {name} {
  set parts [split [string map {\\ ""} $name] /]
  if {[llength $parts] < 2} {
    return [list (top)]
  }
  set names [list [lindex $parts 0]]
  if {[llength $parts] > 2} {
    lappend names [join [lrange $parts 0 1] /]
  }
  return $names
}

set cells [dict create]
set flops [dict create]
set macros [dict create]
foreach inst [[ord::get_db_block] getInsts] {
  set master [[$inst getMaster] getName]
  foreach unit [unit_names [$inst getName]] {
    dict incr cells $unit
    if {[string match *DFF* $master]} {
      dict incr flops $unit
    }
    if {[string match fake* $master]} {
      dict lappend macros $unit $master
    }
  }
}

set all_ends $::env(REPORTS_DIR)/synth_sta_all_endpoints.txt
report_checks -corner WC -path_delay max -format end -slack_max 1e9 -group_path_count 10000000 \
  -digits 1 > $all_ends

# every line is a header of the report or an endpoint, and anything else stops the run
set worst [dict create]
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

set all_macros {}
set all_flops 0
dict for {unit masters} $macros {
  if {[llength [split $unit /]] == 1} {
    lappend all_macros {*}$masters
  }
}
dict for {unit count} $flops {
  if {[llength [split $unit /]] == 1} {
    incr all_flops $count
  }
}
set all_worst [tcl::mathfunc::min {*}[dict values $worst]]

set summary [open $::env(REPORTS_DIR)/synth_units.txt w]
set row "%-48s %10s %10s %12s  %s"
puts $summary [format $row unit instances flops "worst slack" macros]
puts $summary [format $row (total) [llength [[ord::get_db_block] getInsts]] $all_flops $all_worst \
  [macro_text $all_macros]]
foreach unit [lsort [dict keys $cells]] {
  set macro_list [expr {[dict exists $macros $unit] ? [dict get $macros $unit] : {}}]
  set flop_count [expr {[dict exists $flops $unit] ? [dict get $flops $unit] : 0}]
  set slack_text [expr {[dict exists $worst $unit] ? [dict get $worst $unit] : "-"}]
  puts $summary [format $row $unit [dict get $cells $unit] $flop_count $slack_text \
    [macro_text $macro_list]]
}
close $summary
puts "endpoints read $parsed"
