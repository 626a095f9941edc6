# Credit conservation and no FIFO overflow on every output of bk_xbar_out
[tasks]
d2
d4

[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
d2: read_slang --top fv_credit -G FLIT_W=64 -G FIFO_DEPTH=2 bk_pkg.sv bk_xbar_out.sv fv_credit_check.sv fv_credit.sv
d4: read_slang --top fv_credit -G FLIT_W=64 -G FIFO_DEPTH=4 bk_pkg.sv bk_xbar_out.sv fv_credit_check.sv fv_credit.sv
prep -top fv_credit
async2sync

[files]
rtl/bk_pkg.sv
rtl/bk_xbar_out.sv
rtl/fv_credit_check.sv
rtl/fv_credit.sv
