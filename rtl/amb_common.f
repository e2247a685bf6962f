amb_pkg.sv
amb_geom_shape.sv
amb_geom_locate.sv
amb_geom_anc.sv
amb_crc32.sv
amb_ram_1p.sv
amb_ram_2p.sv
amb_sync.sv
amb_fifo.sv
