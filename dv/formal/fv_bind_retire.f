fv_retire_check.sv
fv_bind_retire.sv
