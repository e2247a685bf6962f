// Union-find decoder of one stabilizer type, after amb_common.f
amb_graph.sv
amb_grow_iter.sv
amb_grow_slots.sv
amb_grow_ports.sv
amb_grow_lane.sv
amb_grow_limit.sv
amb_grow_restore.sv
amb_grow_bitmaps.sv
amb_grow_ctrl.sv
amb_grow_read.sv
amb_grow_post.sv
amb_grow.sv
amb_root_query.sv
amb_root_resolve.sv
amb_root_banks.sv
amb_root_find.sv
amb_root_touched.sv
amb_root_writes.sv
amb_root_maint.sv
amb_root.sv
amb_peel_pkg.sv
amb_peel_lane.sv
amb_peel_corr.sv
amb_peel_scan.sv
amb_peel_build.sv
amb_peel.sv
amb_mark_geom.sv
amb_mark_list.sv
amb_mark_write.sv
amb_mark.sv
amb_decoder.sv
