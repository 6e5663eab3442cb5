`verilator_config
// ---------------------------------------------------------------------------
// coverage.vlt  Coverage kept to the shipped RTL
// ---------------------------------------------------------------------------

// Testbenches, macro models and the simulator's own package
coverage_off -file "*dv/*"
coverage_off -file "*verilated_std.sv"
