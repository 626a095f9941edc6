bk_axi_pkg.sv
bk_ram.sv
bk_ni_req_chan.sv
bk_ni_req_rd.sv
bk_ni_req_wr.sv
bk_ni_req.sv
bk_ni_rob_pick.sv
bk_ni_rob_rd.sv
bk_ni_rob_timeout.sv
bk_ni_rob.sv
bk_ni_tgt_in.sv
bk_ni_tgt_time.sv
bk_ni_tgt_pack.sv
bk_ni_tgt.sv
bk_ni_regs.sv
bk_ni.sv
bk_retire_seq.sv
bk_axi_noc.sv
