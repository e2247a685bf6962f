// Peeling engine of one type alone, for unit synthesis
-F amb_common.f
amb_grow_iter.sv
amb_peel_pkg.sv
amb_peel_lane.sv
amb_peel_corr.sv
amb_peel_scan.sv
amb_peel_build.sv
amb_peel.sv
