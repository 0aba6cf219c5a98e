`verilator_config

// Line coverage is reported for the RTL alone. The counters in the testbench,
// the assertions, the reference models, the cover modules and Verilator's
// own std package slowed the coverage runs and are turned off. Cover
// properties and covergroups still count in files with coverage off.
coverage_off -file "*dv/top/*"
coverage_off -file "*dv/sva/*"
coverage_off -file "*dv/cover/*"
coverage_off -file "*/verilated_std.sv"
