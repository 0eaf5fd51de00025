// Coverage exclusions
//
// Each exclusion has its reason in a comment above it.

`verilator_config

// Testbenches, checkers and macro models are not RTL
coverage_off -file "dv/*"
coverage_off -file "*/dv/*"

// The std package that Verilator adds is not RTL
coverage_off -file "*/verilated_std.sv"
