# Setup and hold of the routed layout at both corners, with extracted parasitics.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

# ROUTING
# A signal net with two or more pins and no wire is unrouted. A driver whose
# extracted network misses one of its loads is partly routed, which the
# parasitic annotation shows as a partly unannotated driver. An output that
# drives nothing (the dummy loads of clock tree synthesis) has no parasitics
# either, so such outputs are listed for the report to set apart.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
set unloaded {}
foreach inst [[ord::get_db_block] getInsts] {
  foreach iterm [$inst getITerms] {
    if {![$iterm isOutputSignal]} {
      continue
    }
    set net [$iterm getNet]
    if {$net eq "NULL" || [llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
      lappend unloaded "[$inst getName]/[[$iterm getMTerm] getName]"
    }
  }
}
puts "\nRouting"
puts "unrouted nets $unrouted"
puts "unloaded outputs [llength $unloaded]"
foreach pin $unloaded {
  puts " $pin"
}
report_parasitic_annotation -report_unannotated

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

# CLOCK LATENCY
# The port budgets are taken from the clock at one flop of the unit (the
# reference pin of the port delays), so the tree's spread is reported with them.
foreach corner $::env(CORNERS) {
  puts "\nClock latency, corner $corner"
  report_clock_latency -scenes $corner
}
