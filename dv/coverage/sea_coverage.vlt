`verilator_config

// every coverage exclusion of make coverage, each with its reason; cover properties stay counted
// in excluded files

// the testbenches are not the design under test
coverage_off -file "*dv/*"

// bound checkers are verification code, and their cover properties are reported on their own
coverage_off -file "*rtl/check/*"
