// =============================================================================
// coverage.vlt : files kept out of coverage builds
// =============================================================================

`verilator_config

// macro models and testbench wrappers
coverage_off -file "*/rtl/macros/*"
coverage_off -file "*/dv/*"
