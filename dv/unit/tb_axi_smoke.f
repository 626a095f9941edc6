-F ../../rtl/bk_ram_models.f
-F ../../rtl/bk_axi_noc.f
-F ../formal/fv_bind_rob.f
-F ../formal/fv_bind_tgt.f
-F ../formal/fv_bind_retire.f
tb_axi_smoke.sv
