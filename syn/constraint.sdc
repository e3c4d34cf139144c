set clk_period 2500
set port_max_pct 0.30
set port_min_pct 0.05

create_clock -name core_clock -period $clk_period [get_ports i_clk]

set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]

set_input_delay -max [expr {$clk_period * $port_max_pct}] -clock core_clock $data_inputs
set_input_delay -min [expr {$clk_period * $port_min_pct}] -clock core_clock $data_inputs
set_output_delay -max [expr {$clk_period * $port_max_pct}] -clock core_clock [all_outputs]
set_output_delay -min [expr {$clk_period * $port_min_pct}] -clock core_clock [all_outputs]
