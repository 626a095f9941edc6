# Fault-region formation on a 4x4 mesh of bk_region units with the control tree modelled,
# bounded, for every pattern of up to two harvested tiles
[options]
mode bmc
depth 106
timeout 1200

[engines]
abc bmc3

[script]
read_slang --top fv_region -G COLS=4 -G ROWS=4 -G MAX_FAULTS=2 -G FORM_BOUND=102 bk_pkg.sv bk_region_ring.sv bk_region.sv fv_region.sv
prep -top fv_region
async2sync

[files]
rtl/bk_pkg.sv
rtl/bk_region_ring.sv
rtl/bk_region.sv
rtl/fv_region.sv
