fv_rob_check.sv
fv_bind_rob.sv
