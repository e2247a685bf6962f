tb_pkg.sv
tb_phase_pkg.sv
tb_apb_master.sv
tb_readout.sv
tb_sequencer.sv
tb_scoreboard.sv
tb_env.sv
tb_cover.sv
