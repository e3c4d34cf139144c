`verilator_config

// Read only by the coverage build. Every exclusion carries its reason.
