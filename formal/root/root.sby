[options]
# Bounded at 12 cycles, the first four of them the clear pass. Depth 14 did not finish.
mode bmc
depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL amb_pkg.sv amb_ram_2p.sv amb_root_query.sv amb_root_resolve.sv amb_root.sv amb_root_harness.sv --top amb_root_harness
prep -top amb_root_harness

[files]
../../rtl/amb_pkg.sv
../../rtl/amb_ram_2p.sv
../../rtl/amb_root_query.sv
../../rtl/amb_root_resolve.sv
../../rtl/amb_root.sv
amb_root_harness.sv
