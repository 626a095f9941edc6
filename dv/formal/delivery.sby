# Delivery of one packet of up to four flits between any two tiles of a 3x3 mesh of router
# data paths, bounded
[options]
mode bmc
depth 25
timeout 900

[engines]
abc bmc3

[script]
read_slang --top fv_delivery -G COLS=3 -G ROWS=3 -G FLIT_W=64 -G FIFO_DEPTH=4 -G MAX_FLITS=4 -G BOUND=19 bk_pkg.sv bk_lfsr.sv bk_in_port.sv bk_route.sv bk_alloc.sv bk_xbar_out.sv bk_turn_ctl.sv fv_delivery.sv
prep -top fv_delivery
async2sync

[files]
rtl/bk_pkg.sv
rtl/bk_lfsr.sv
rtl/bk_in_port.sv
rtl/bk_route.sv
rtl/bk_alloc.sv
rtl/bk_xbar_out.sv
rtl/bk_turn_ctl.sv
rtl/fv_delivery.sv
