amb_ingest.sv
amb_detect.sv
amb_synq.sv
