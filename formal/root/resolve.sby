# Root table resolve against a lane-order reference, two lanes and 16 nodes
# The prove task is unbounded by induction. The harness checks are registered, so depth 2 is one
# cycle of induction, and depth 1 fails. The cover task shows a found root that the last group
# changed, two unions on one root, B winning them, and a capped odd query.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 6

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
