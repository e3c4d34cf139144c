`verilator_config

// Read only by the coverage build. Every exclusion carries its reason.

// The counters on the ?: arms of the select tree make Verilator settle
// node_valid over several passes, and the immediate assertion
// a_second_after_first then fires on a value that has not settled (at time 0
// in the load queue testbench). Without points in this file the tests pass as
// in the plain build, so the file is left out until the check is made
// deferred or clocked.
coverage_off -file "*/mfl_lq_age_pick.sv"
