// =============================================================================
// coverage.vlt : line and branch coverage of the RTL only
// =============================================================================

`verilator_config

// Testbench, checkers and models keep their cover properties only
coverage_off -file "dv/*"
