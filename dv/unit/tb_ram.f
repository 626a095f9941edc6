-F ../../rtl/bk_ram_models.f
../../rtl/bk_ram.sv
tb_ram.sv
