tb_region.sv
