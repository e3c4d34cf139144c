# REFERENCE FLOP
# A macro's clock pin is taken only when the unit has no flop of its own.
set flops {}
set macros {}
foreach pin [all_registers -clock core_clock -edge_triggered -clock_pins] {
  set name [get_full_name $pin]
  if {[get_property [get_cells -of_objects $pin] is_macro]} {
    lappend macros $name
  } else {
    lappend flops $name
  }
}
set reference [lindex [concat [lsort $flops] [lsort $macros]] 0]
if {$reference eq ""} {
  error "no register on core_clock to take the port budgets from"
}
puts "Port budgets taken from the clock at $reference"

# PORT BUDGETS
# The percentages and the input list are the synthesis SDC's own variables.
set reference [get_pins $reference]
set max_delay [expr {$::clk_period * $::port_max_pct}]
set min_delay [expr {$::clk_period * $::port_min_pct}]
set_input_delay -max $max_delay -clock core_clock -reference_pin $reference $::data_inputs
set_input_delay -min $min_delay -clock core_clock -reference_pin $reference $::data_inputs
set_output_delay -max $max_delay -clock core_clock -reference_pin $reference [all_outputs]
set_output_delay -min $min_delay -clock core_clock -reference_pin $reference [all_outputs]
