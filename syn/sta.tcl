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
