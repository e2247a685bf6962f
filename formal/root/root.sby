# Root table against a lane-order reference, from any table that union by size can leave
# Bounded at depth 7 with four find slots. The harness checks are registered, so they cover the
# reset cycle and 5 cycles of requests: the first results of activity-only groups, and union
# requests through the find stage, but no union result, which comes later.
# Step 7 took more than 5 minutes of solver time. The find stage's conditions of the resolve
# proof (FIND_CHECK) are left out, because they are checked only where a request reaches the
# resolve, which this depth does not reach. Union results are proved by flight.sby.
[options]
mode bmc
depth 7

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL -G FIND_CHECK=0 amb_pkg.sv amb_ram_2p.sv amb_root_query.sv amb_root_resolve.sv amb_root_banks.sv amb_root_find.sv amb_root_touched.sv amb_root_writes.sv amb_root_maint.sv amb_root.sv amb_root_found_check.sv amb_root_harness.sv --top amb_root_harness
prep -top amb_root_harness
flatten
memory_map
opt -fast

[files]
../../rtl/amb_pkg.sv
../../rtl/amb_ram_2p.sv
../../rtl/amb_root_query.sv
../../rtl/amb_root_resolve.sv
../../rtl/amb_root_banks.sv
../../rtl/amb_root_find.sv
../../rtl/amb_root_touched.sv
../../rtl/amb_root_writes.sv
../../rtl/amb_root_maint.sv
../../rtl/amb_root.sv
amb_root_found_check.sv
amb_root_instance.svh
amb_root_harness.sv
