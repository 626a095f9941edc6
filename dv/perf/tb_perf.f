../tb/tb_pattern_pkg.sv
tb_perf.sv
