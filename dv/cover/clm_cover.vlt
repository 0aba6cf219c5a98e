`verilator_config

// Line coverage is reported for the RTL alone. The counters in the testbench,
// the assertions, the reference models and Verilator's own std package
// slowed the coverage runs and are turned off.
coverage_off -file "*dv/top/*"
coverage_off -file "*dv/sva/*"
coverage_off -file "*/verilated_std.sv"
