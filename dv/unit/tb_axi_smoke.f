-F ../../rtl/bk_ram_models.f
-F ../../rtl/bk_axi_noc.f
tb_axi_smoke.sv
