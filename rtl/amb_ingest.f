// Syndrome ingest alone, for synthesis and layout of the unit
-F amb_common.f
amb_ingest_frame.sv
amb_ingest.sv
