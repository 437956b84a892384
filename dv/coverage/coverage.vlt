// =============================================================================
// coverage.vlt : line and branch coverage of the RTL only
// =============================================================================

`verilator_config

// Testbench, checkers and models keep their cover properties only
coverage_off -file "dv/*"

// The top testbench's tasks and functions are kept out of line, or the test
// dispatch becomes one function too large to compile. They use the
// testbench's own variables, which Verilator reports as impure but runs
// correctly, as the top-level tests show by passing in the coverage run.
lint_off -rule IMPURE -file "*dv/tb/top/*"
