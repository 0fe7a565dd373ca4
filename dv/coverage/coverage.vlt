`verilator_config

// Testbench and memory models
// Only design lines are counted in the report, so these files get no line
// counters, which keeps the counters out of the testbench's hot loops.
coverage_off -file "*dv/*"
coverage_off -file "*rtl/macro_models/*"
