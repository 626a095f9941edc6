-F ../../rtl/bk_ram_models.f
-F ../../rtl/bk_axi_noc.f
tb_axi_pkg.sv
tb_axi_master.sv
tb_axi_slave.sv
tb_axi_check.sv
tb_axi_apb.sv
tb_axi_noc.sv
