# Root table handoff from the find stage to the resolve, two lanes, two find slots and 16 nodes
# Unbounded by induction, from any table, requests and maintenance
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL amb_pkg.sv amb_ram_2p.sv amb_root_query.sv amb_root_resolve.sv amb_root_banks.sv amb_root_find.sv amb_root_touched.sv amb_root_writes.sv amb_root_maint.sv amb_root.sv amb_root_handoff_harness.sv --top amb_root_handoff_harness
prep -top amb_root_handoff_harness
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
amb_root_handoff_harness.sv
