# Grant bounds of bk_alloc: four grants to other inputs for a mesh input, 36 for the local input
[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_slang --top fv_grant bk_pkg.sv bk_alloc.sv fv_grant_check.sv fv_grant.sv
prep -top fv_grant
async2sync

[files]
rtl/bk_pkg.sv
rtl/bk_alloc.sv
rtl/fv_grant_check.sv
rtl/fv_grant.sv
