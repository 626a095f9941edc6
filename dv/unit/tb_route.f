tb_route.sv
