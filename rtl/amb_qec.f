amb_pkg.sv
amb_geom_shape.sv
amb_geom_locate.sv
amb_geom_anc.sv
amb_crc32.sv
amb_ram_1p.sv
amb_ram_2p.sv
amb_sync.sv
amb_fifo.sv
amb_ingest_frame.sv
amb_ingest.sv
amb_detect.sv
amb_synq.sv
amb_window_load.sv
amb_window_marks.sv
amb_window_ring.sv
amb_window.sv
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
amb_frame.sv
amb_monitor.sv
amb_regs_counter.sv
amb_regs_thresholds.sv
amb_regs_table.sv
amb_regs.sv
amb_calib_expand.sv
amb_calib.sv
amb_apb_bridge.sv
amb_qec.sv
