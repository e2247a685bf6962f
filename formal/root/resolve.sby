# Root table resolve against a lane-order reference, two lanes and 16 nodes
# Unbounded by induction, from any roots that the find stage can hand over

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL amb_pkg.sv amb_root_resolve.sv amb_root_found_check.sv amb_root_resolve_harness.sv --top amb_root_resolve_harness
prep -top amb_root_resolve_harness
flatten
opt -fast

[files]
../../rtl/amb_pkg.sv
../../rtl/amb_root_resolve.sv
amb_root_found_check.sv
amb_root_resolve_harness.sv
