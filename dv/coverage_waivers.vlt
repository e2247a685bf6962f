// Coverage exclusions
//
// Every exclusion gives its reason on the line above.

`verilator_config

// Count only the design, not the testbenches and models
coverage_off -file "*/dv/*"

// The growth engine calls opposite() with loop constants only, and Verilator folds the calls for
// space slots at compile time, so their branch is never counted although every space slot reads
// and forwards through it
coverage_off -file "*/rtl/amb_grow_read.sv" -lines 89-90

// A node is in one group of a scan and the phase changes only while the pipeline is idle, so no
// group in flight writes a node that a later group owns, and the own entry is never forwarded
coverage_off -file "*/rtl/amb_grow_read.sv" -lines 423-424

// Error branches of the assertions on forwarding and report order, which only a design fault
// reaches
coverage_off -file "*/rtl/amb_grow_read.sv" -lines 516-523
coverage_off -file "*/rtl/amb_grow_post.sv" -lines 408-410
