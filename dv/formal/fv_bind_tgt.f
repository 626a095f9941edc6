fv_tgt_check.sv
fv_bind_tgt.sv
