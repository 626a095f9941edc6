tb_axi_probe.sv
