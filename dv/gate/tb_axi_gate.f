../axi/tb_axi_pkg.sv
../axi/tb_axi_master.sv
../axi/tb_axi_slave.sv
../axi/tb_axi_check.sv
../axi/tb_axi_apb.sv
../axi/tb_axi_noc.sv
