// Lint waivers
//
// Every waiver names one rule on one file and gives its reason on the line above.

`verilator_config

// The package holds constants for every unit, and a build of one module reads only a few
lint_off -rule UNUSEDPARAM -file "*rtl/amb_pkg.sv"

// Detection reads only the support outputs of its geometry lookup
lint_off -rule PINCONNECTEMPTY -file "*rtl/amb_detect.sv"
