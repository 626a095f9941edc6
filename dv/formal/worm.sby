# Worm contiguity on every output of bk_in_port, bk_alloc and bk_xbar_out together,
# unbounded at FIFO depth 2 and bounded at depth 4
[tasks]
d2
d4

[options]
d2: mode prove
d4: mode bmc
d4: depth 11
timeout 600

[engines]
d2: abc pdr
d4: abc bmc3

[script]
d2: read_slang --top fv_worm -G FLIT_W=64 -G FIFO_DEPTH=2 bk_pkg.sv bk_in_port.sv bk_alloc.sv bk_xbar_out.sv fv_worm_check.sv fv_worm.sv
d4: read_slang --top fv_worm -G FLIT_W=64 -G FIFO_DEPTH=4 bk_pkg.sv bk_in_port.sv bk_alloc.sv bk_xbar_out.sv fv_worm_check.sv fv_worm.sv
prep -top fv_worm
async2sync

[files]
rtl/bk_pkg.sv
rtl/bk_in_port.sv
rtl/bk_alloc.sv
rtl/bk_xbar_out.sv
rtl/fv_worm_check.sv
rtl/fv_worm.sv
