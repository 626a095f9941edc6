../../rtl/bk_axi_pkg.sv
../../rtl/bk_ni_regs.sv
tb_ni_regs.sv
