amb_window_load.sv
amb_window_marks.sv
amb_window_ring.sv
amb_window.sv
amb_frame.sv
