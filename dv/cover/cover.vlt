`verilator_config
// ============================================================================
// cover.vlt  Coverage builds: count the RTL only
// ============================================================================

// Testbenches, models, proof harnesses and the cover modules
coverage_off -file "*/dv/*"
coverage_off -file "*/formal/*"
coverage_off -file "*/verilated_std.sv"
