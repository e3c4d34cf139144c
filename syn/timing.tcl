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
}

read_verilog [lindex [glob $work/results/asap7/*/*/1_2_yosys.v] 0]
link_design mfl_lsu
read_sdc $::env(MFL_ROOT)/syn/constraint.sdc

report_checks -path_delay max -group_path_count 5 -format end
report_checks -path_delay max -fields {slew cap} -digits 1
report_worst_slack -max
report_worst_slack -min
report_tns
