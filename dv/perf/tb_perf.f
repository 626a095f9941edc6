tb_perf.sv
