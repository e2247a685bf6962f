# Monitor grant and stall proof

# The prove task is unbounded (PDR). The cover task shows each rule's case within 40 cycles.
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL amb_pkg.sv amb_monitor.sv amb_monitor_harness.sv --top amb_monitor_harness
prep -top amb_monitor_harness

[files]
../../rtl/amb_pkg.sv
../../rtl/amb_monitor.sv
amb_monitor_harness.sv
