source $::env(SCRIPTS_DIR)/load.tcl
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

set worst [dict create]
set parsed 0
set stream [open $all_ends r]
while {[gets $stream line] >= 0} {
  if {![regexp {^(\S+)\s.*\s(-?[0-9]+\.[0-9])\s+\((MET|VIOLATED)\)} $line -> pin slack]} {
    continue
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

set summary [open $::env(REPORTS_DIR)/synth_units.txt w]
puts $summary [format "%-48s %10s %10s %12s  %s" unit instances flops "worst slack" macros]
foreach unit [lsort [dict keys $cells]] {
  set macro_text ""
  if {[dict exists $macros $unit]} {
    set counts [dict create]
    foreach master [dict get $macros $unit] {
      dict incr counts $master
    }
    set macro_text [join [lmap {master count} $counts {format "%d %s" $count $master}] ", "]
  }
  set flop_count [expr {[dict exists $flops $unit] ? [dict get $flops $unit] : 0}]
  set slack_text [expr {[dict exists $worst $unit] ? [dict get $worst $unit] : "-"}]
  puts $summary [format "%-48s %10d %10d %12s  %s" $unit [dict get $cells $unit] $flop_count \
    $slack_text $macro_text]
}
close $summary
puts "endpoints read $parsed"
