// Root table alone, for unit synthesis and layout
amb_pkg.sv
amb_ram_2p.sv
amb_root_query.sv
amb_root_resolve.sv
amb_root_banks.sv
amb_root_find.sv
amb_root_touched.sv
amb_root_writes.sv
amb_root_maint.sv
amb_root.sv
