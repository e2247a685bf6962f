// Coverage exclusions
//
// Every exclusion gives its reason on the line above.

`verilator_config

// Count only the design, not the testbenches and models
coverage_off -file "*/dv/*"
