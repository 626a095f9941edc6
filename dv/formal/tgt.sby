# Whole response packets and RREADY of bk_ni_tgt with two slots, an in-order slave and no timeout
[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
read_slang --top fv_tgt bk_pkg.sv bk_axi_pkg.sv bk_ram.sv bk_ni_tgt_in.sv bk_ni_tgt_time.sv bk_ni_tgt_pack.sv bk_ni_tgt.sv fv_tgt_check.sv fv_tgt.sv
prep -top fv_tgt
async2sync

[files]
rtl/bk_pkg.sv
rtl/bk_axi_pkg.sv
rtl/bk_ram.sv
rtl/bk_ni_tgt_in.sv
rtl/bk_ni_tgt_time.sv
rtl/bk_ni_tgt_pack.sv
rtl/bk_ni_tgt.sv
rtl/fv_tgt_check.sv
rtl/fv_tgt.sv
