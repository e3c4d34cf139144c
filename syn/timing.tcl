# Pre-placement setup and hold check of the synthesized netlist at both corners.
set platform $::env(FLOW_HOME)/platforms/asap7
set work $::env(SYNTH_WORK)

define_corners WC BC
foreach corner {WC BC} suffix {SS FF} {
  foreach lib [glob $platform/lib/NLDM/*RVT_${suffix}_nldm*.lib*] {
    read_liberty -corner $corner $lib
  }
  read_liberty -corner $corner $platform/lib/NLDM/fakeregfile_64x64.lib
  read_liberty -corner $corner $platform/lib/NLDM/fakeram7_256x32.lib
  if {[info exists ::env(MFL_TOP)] && $::env(MFL_TOP) eq "mfl_tlb"} {
    read_liberty -corner $corner $platform/lib/NLDM/fakeram7_256x256.lib
    read_liberty -corner $corner $platform/lib/NLDM/fakeram7_128x64.lib
  }
}

read_verilog [lindex [glob $work/results/asap7/*/*/1_2_yosys.v] 0]
if {[info exists ::env(MFL_TOP)]} {
  link_design $::env(MFL_TOP)
} else {
  link_design mfl_lsu
}
read_sdc $::env(MFL_ROOT)/syn/constraint.sdc

report_checks -path_delay max -group_path_count 5 -format end
report_checks -path_delay max -fields {slew cap} -digits 1
report_worst_slack -max
report_worst_slack -min
report_tns

# SLACK PER CORNER
foreach corner {WC BC} {
  foreach check {max min} {
    puts "\nWorst $check slack, corner $corner"
    report_checks -path_delay $check -scenes $corner -format slack_only
  }
}

# INPUT TO OUTPUT PATHS
# Every input that reaches an output is searched alone. A search from all inputs
# at once keeps a fixed number of paths per output and can drop whole pairs.
set io_inputs {}
foreach start [get_fanin -to [all_outputs] -startpoints_only -flat] {
  set port [get_ports -quiet [get_full_name $start]]
  if {$port ne "" && [get_full_name $port] ne "i_clk"} {
    lappend io_inputs $port
  }
}

foreach corner {WC BC} {
  foreach check {max min} {
    set rows {}
    foreach input $io_inputs {
      foreach path [find_timing_paths -from $input -to [all_outputs] -path_delay $check \
                      -scenes $corner -group_path_count [llength [all_outputs]]] {
        lappend rows [list [get_property $path slack] [get_full_name $input] \
                        [get_full_name [get_property $path endpoint]]]
      }
    }

    puts "\nInput to output paths, $check, corner $corner"
    if {$rows eq {}} {
      puts "No paths found."
      continue
    }
    puts [format "%-32s %-32s %10s" Startpoint Endpoint Slack]
    foreach row [lsort -real -index 0 $rows] {
      puts [format "%-32s %-32s %10.2f" [lindex $row 1] [lindex $row 2] [lindex $row 0]]
    }
  }
}

# WORST SLACK PER UNIT
# The netlist is flat, so the register and macro inputs of a unit are found by
# the instance path at the front of their names.
set units {
  alloc        {^u_alloc\.}
  store_set    {^u_store_set\.}
  load_queue   {^u_load_queue\.}
  load_pipe    {^g_load_pipe\[[0-9]+\]\.u_load_pipe\.}
  store_pipe   {^u_store_pipe\.}
  store_queue  {^u_store_queue\.}
  store_buffer {^u_store_buffer\.}
  atomic       {^u_atomic\.}
  l1d          {^u_l1d\.[^.]*$}
  l1d_ctrl     {^u_l1d\.u_ctrl\.}
  l1d_state    {^u_l1d\.u_state\.}
  l1d_arrays   {^u_l1d\.u_arrays\.}
  mshr         {^u_l1d\.u_mshr\.}
  l1d_probe    {^u_l1d\.u_probe\.}
  l1d_ack      {^u_l1d\.u_ack\.}
}
set unit_pins [dict create]
foreach pin [all_registers -data_pins] {
  set name [string map {\\ {}} [get_full_name $pin]]
  foreach {unit pattern} $units {
    if {[regexp $pattern [file dirname $name]]} {
      dict lappend unit_pins $unit $pin
      break
    }
  }
}

puts "\nWorst slack per unit"
puts [format "%-14s %8s %10s %10s %10s %10s" Unit Endpoints "Setup WC" "Setup BC" "Hold WC" "Hold BC"]
foreach {unit pattern} $units {
  if {![dict exists $unit_pins $unit]} {
    puts [format "%-14s %8d" $unit 0]
    continue
  }
  set pins [dict get $unit_pins $unit]
  set row [format "%-14s %8d" $unit [llength $pins]]
  foreach {check corner} {max WC max BC min WC min BC} {
    set path [lindex [find_timing_paths -to $pins -path_delay $check -scenes $corner \
                        -group_path_count 1] 0]
    if {$path eq ""} {
      append row [format " %10s" none]
    } else {
      append row [format " %10.2f" [get_property $path slack]]
    }
  }
  puts $row
}
