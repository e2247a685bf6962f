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

// Error branches of the assertions on forwarding, on the groups in flight and on report order,
// which only a design fault reaches
coverage_off -file "*/rtl/amb_grow_read.sv" -lines 511-518
coverage_off -file "*/rtl/amb_grow_read.sv" -lines 560-566
coverage_off -file "*/rtl/amb_grow_read.sv" -lines 577-580
coverage_off -file "*/rtl/amb_grow_post.sv" -lines 408-410
