[options]
mode bmc
depth 14

[engines]
abc bmc3

[script]
read_slang -DSYNTHESIS -DFORMAL amb_pkg.sv amb_ram_2p.sv amb_root.sv amb_root_harness.sv --top amb_root_harness
prep -top amb_root_harness

[files]
../../rtl/amb_pkg.sv
../../rtl/amb_ram_2p.sv
../../rtl/amb_root.sv
amb_root_harness.sv
