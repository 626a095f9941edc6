tb_turn_ctl.sv
