# Root table against a lane-order reference, from any table that union by size can leave
# Bounded at depth 8. The harness checks are registered, so they cover the reset cycle and 6
# cycles of requests. Depth 9 did not finish within 5 minutes of solver time. The find stage's
# conditions of the resolve proof (FIND_CHECK) are left out, because with them depth 8 did not
# finish within 4 minutes with any of the three solvers. Bitwuzla takes about 3 minutes, where yices
# took 6.5 and boolector 5.
[options]
mode bmc
depth 8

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
amb_root_harness.sv
