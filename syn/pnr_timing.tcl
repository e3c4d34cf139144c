# Setup and hold of the routed layout at both corners, with extracted parasitics.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

# SLACK PER CORNER
puts "\nSlack per corner"
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach check {max min} {
    set worst [sta::worst_slack_scene $scene $check]
    set total [sta::total_negative_slack_scene_cmd $scene $check]
    puts [format "corner %s %s wns %s tns %s" $corner $check \
            [sta::format_time $worst 2] [sta::format_time $total 2]]
  }
}

# WORST PATHS
foreach corner $::env(CORNERS) {
  foreach check {max min} {
    puts "\nWorst $check paths, corner $corner"
    report_checks -path_delay $check -scenes $corner -group_path_count 5 -format end
    report_checks -path_delay $check -scenes $corner -fields {slew cap fanout} -digits 1
  }
}
