fv_credit_check.sv
fv_grant_check.sv
fv_worm_check.sv
fv_noc_credit.sv
fv_bind.sv
