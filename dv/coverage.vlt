// =============================================================================
// coverage.vlt
// Coverage exclusions of the instrumented test builds
// =============================================================================

`verilator_config

// Testbenches, the reference model and unit models are not design
coverage_off -file "dv/*"

// Bound checkers and binds are assertions, not shipped logic
coverage_off -file "rtl/chk/*"

// The simulator's standard package
coverage_off -file "*verilated_std.sv"
