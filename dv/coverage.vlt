// ============================================================================
// coverage.vlt : Verilator settings of the coverage models
// ============================================================================
`verilator_config

// Line and branch points of the testbenches and checkers are not measured,
// and leaving them out makes the models smaller. Their cover properties and
// covergroup bins still count.
coverage_off -file "dv/*"
