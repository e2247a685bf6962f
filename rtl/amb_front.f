amb_ingest_frame.sv
amb_ingest.sv
amb_detect.sv
amb_synq.sv
