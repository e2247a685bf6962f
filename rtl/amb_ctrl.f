amb_monitor.sv
amb_regs_counter.sv
amb_regs_thresholds.sv
amb_regs.sv
amb_apb_bridge.sv
