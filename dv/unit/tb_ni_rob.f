../../rtl/bk_axi_pkg.sv
-F ../../rtl/bk_ram_models.f
../../rtl/bk_ram.sv
../../rtl/bk_ni_rob_pick.sv
../../rtl/bk_ni_rob_rd.sv
../../rtl/bk_ni_rob_timeout.sv
../../rtl/bk_ni_rob.sv
-F ../formal/fv_bind_rob.f
tb_ni_rob.sv
