# Per-ID order and one answer per transaction of bk_ni_rob with four slots, two blocks and one-chunk bursts
[tasks]
slots4
slots2
cover

[options]
slots4: mode bmc
slots4: depth 9
slots2: mode bmc
slots2: depth 13
cover: mode cover
cover: depth 13
timeout 1200

[engines]
slots4: abc bmc3
slots2: abc bmc3
cover: smtbmc yices

[script]
slots4: read_slang --top fv_rob -G USED_SLOTS=4 bk_pkg.sv bk_axi_pkg.sv bk_ram.sv bk_ni_rob_pick.sv bk_ni_rob_rd.sv bk_ni_rob_timeout.sv bk_ni_rob.sv fv_rob_check.sv fv_rob.sv
slots2: read_slang --top fv_rob -G USED_SLOTS=2 bk_pkg.sv bk_axi_pkg.sv bk_ram.sv bk_ni_rob_pick.sv bk_ni_rob_rd.sv bk_ni_rob_timeout.sv bk_ni_rob.sv fv_rob_check.sv fv_rob.sv
cover: read_slang --top fv_rob -G USED_SLOTS=2 bk_pkg.sv bk_axi_pkg.sv bk_ram.sv bk_ni_rob_pick.sv bk_ni_rob_rd.sv bk_ni_rob_timeout.sv bk_ni_rob.sv fv_rob_check.sv fv_rob.sv
prep -top fv_rob
async2sync

[files]
rtl/bk_pkg.sv
rtl/bk_axi_pkg.sv
rtl/bk_ram.sv
rtl/bk_ni_rob_pick.sv
rtl/bk_ni_rob_rd.sv
rtl/bk_ni_rob_timeout.sv
rtl/bk_ni_rob.sv
rtl/fv_rob_check.sv
rtl/fv_rob.sv
