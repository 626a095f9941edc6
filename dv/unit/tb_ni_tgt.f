-F ../../rtl/bk_ram_models.f
../../rtl/bk_axi_pkg.sv
../../rtl/bk_ram.sv
../../rtl/bk_ni_tgt_in.sv
../../rtl/bk_ni_tgt_time.sv
../../rtl/bk_ni_tgt_pack.sv
../../rtl/bk_ni_tgt.sv
-F ../formal/fv_bind_tgt.f
tb_ni_tgt.sv
