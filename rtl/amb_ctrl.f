amb_monitor.sv
amb_regs_counter.sv
amb_regs_thresholds.sv
amb_regs_table.sv
amb_regs.sv
amb_calib_expand.sv
amb_calib.sv
amb_apb_bridge.sv
