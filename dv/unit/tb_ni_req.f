-F ../../rtl/bk_ram_models.f
../../rtl/bk_axi_pkg.sv
../../rtl/bk_ram.sv
../../rtl/bk_ni_req_chan.sv
../../rtl/bk_ni_req_rd.sv
../../rtl/bk_ni_req_wr.sv
../../rtl/bk_ni_req.sv
tb_ni_req.sv
