# Root table against a lane-order reference, from any table that union by size can leave
# Bounded at 8 cycles, the reset cycle and 7 cycles of requests. Depth 9 did not finish
# within 5 minutes of solver time.
[options]
mode bmc
depth 8

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL amb_pkg.sv amb_ram_2p.sv amb_root_query.sv amb_root_resolve.sv amb_root_banks.sv amb_root.sv amb_root_harness.sv --top amb_root_harness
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
../../rtl/amb_root.sv
amb_root_harness.sv
