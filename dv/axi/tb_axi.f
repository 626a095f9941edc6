-F ../../rtl/bk_ram_models.f
-F ../../rtl/bk_axi_noc.f
-F ../formal/fv_bind_rob.f
-F ../formal/fv_bind_tgt.f
-F ../formal/fv_bind_retire.f
tb_axi_pkg.sv
tb_axi_master.sv
tb_axi_slave.sv
tb_axi_check.sv
tb_axi_apb.sv
tb_axi_noc.sv
