// Lint waivers
//
// Every waiver names one rule on one file and gives its reason on the line above.

`verilator_config

// The package holds constants for every unit, and a build of one module reads only a few
lint_off -rule UNUSEDPARAM -file "*rtl/amb_pkg.sv"

// Geometry lookups, FIFO counts and busy flags are left open where a unit needs only
// part of them, and synthesis removes the logic behind an open output
lint_off -rule PINCONNECTEMPTY

// APB protection is accepted and ignored, as the interface specification allows
lint_off -rule UNUSEDSIGNAL -file "*rtl/amb_qec.sv" -match "*i_pprot*"

// The macro choice of a RAM applies to synthesis alone, because simulation runs the array model
lint_off -rule UNUSEDPARAM -file "*rtl/amb_ram_2p.sv" -match "*'MACRO'*"
