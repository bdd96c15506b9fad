`verilator_config

// RTL ONLY
// Line and branch points are left out of the testbenches, checkers and macro
// models, which the coverage report does not read, and out of the test code
// in particular, which is large. Cover properties and cover groups are
// counted as before.
coverage_off -file "dv/*"
coverage_off -file "rtl/mem/sim/*"
coverage_off -file "*/verilated_std.sv"
