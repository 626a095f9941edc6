tb_noc_pkg.sv
tb_pattern_pkg.sv
tb_tile.sv
tb_apb.sv
tb_link_monitor.sv
tb_bead_monitor.sv
tb_status_monitor.sv
tb_noc.sv
