`verilator_config

// Line and branch coverage is kept for the RTL alone, because the testbench and checker code would
// make the system build far larger. Cover properties and covergroups are counted in every file.
coverage_off -file "dv/*"
coverage_off -file "*/verilated_std.sv"
