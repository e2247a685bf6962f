# Root table by induction, two lanes, two find slots and 16 nodes
# Each task proves some of the harness's invariant groups by induction and takes the others as
# held in the cycle before, so the two tasks together would prove every group. A fire that finds
# no free row of touched roots is assumed away (a_touched_no_overflow checks it in simulation).
# Not closed. Within the limit of 240 seconds of wall clock a task (the model's preparation
# included), the order task's base case passes and its induction step is undecided (TIMEOUT). The
# table task's induction step fails, so its invariants are not inductive, and its base case is
# undecided. Without the limit the table task's base case did not finish in 17 minutes of solver
# time. The limit leaves room for the preparation, which took over a minute on a loaded
# two-core machine, where SymbiYosys stopped the task before it had a model and gave no status.
[tasks]
table
order

[options]
mode prove
depth 2
timeout 240

[engines]
smtbmc yices

[script]
table: read_slang -DSYNTHESIS -DFORMAL -G GOALS=31 amb_pkg.sv amb_ram_2p.sv amb_root_query.sv amb_root_resolve.sv amb_root_banks.sv amb_root_find.sv amb_root_touched.sv amb_root_writes.sv amb_root_maint.sv amb_root.sv amb_root_reference.sv amb_root_flight_harness.sv --top amb_root_flight_harness
order: read_slang -DSYNTHESIS -DFORMAL -G GOALS=32 amb_pkg.sv amb_ram_2p.sv amb_root_query.sv amb_root_resolve.sv amb_root_banks.sv amb_root_find.sv amb_root_touched.sv amb_root_writes.sv amb_root_maint.sv amb_root.sv amb_root_reference.sv amb_root_flight_harness.sv --top amb_root_flight_harness
prep -top amb_root_flight_harness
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
amb_root_instance.svh
amb_root_reference.sv
amb_root_flight_harness.sv
