# Step order of bk_retire_seq on 2x2 tiles with free mesh acknowledges and drained bits
[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
read_slang --top fv_retire bk_pkg.sv bk_axi_pkg.sv bk_retire_seq.sv fv_retire_check.sv fv_retire.sv
prep -top fv_retire
async2sync

[files]
rtl/bk_pkg.sv
rtl/bk_axi_pkg.sv
rtl/bk_retire_seq.sv
rtl/fv_retire_check.sv
rtl/fv_retire.sv
