# bk_router timing constraints

# Times in ps, loads in fF (ASAP7 library units)
set clock_period 2083

create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# Link budget between neighboring routers, counted from the clock source.
# Every router output leaves a register, so the sender needs its clock tree
# (200), clock-to-output and port buffer (250) and a spare 50. The wire with its
# repeaters takes 200, and the neighbor's logic up to its capture register gets
# the rest (1383). The sender sees wire and neighbor as output delay, the
# neighbor sees sender and wire as input delay.
set link_launch 500
set link_wire 200
set link_in_max [expr {$link_launch + $link_wire}]
set link_out_max [expr {$clock_period - $link_launch}]

# Earliest arrival at the fast corner: the neighbor's clock tree (80) and
# register (20). Both neighbors have alike trees, so the same figure bounds
# what this router must hold for the neighbor.
set link_in_min 100
set link_out_min [expr {-$link_in_min}]

# Tile side: the tile's own register and logic take 800 ps on each side, and
# its register arrives as early as a neighbor's
set tile_in_max 800
set tile_out_max 800
set tile_in_min $link_in_min
set tile_out_min [expr {-$tile_in_min}]

set link_inputs [get_ports {link_in_ctl_i* link_in_data_i* credit_in_i* side_i*
  tree_down_i* tree_up_east_i* tree_up_north_i*}]
set link_outputs [get_ports {link_out_ctl_o* link_out_data_o* credit_out_o* side_o*
  tree_down_o* tree_up_o*}]

set tile_inputs [get_ports {inj_tvalid_i inj_tdata_i* inj_tlast_i ej_tready_i
  err_ready_i harvest_i retire_req_i}]
set tile_outputs [get_ports {inj_tready_o ej_tvalid_o ej_tdata_o* ej_tlast_o err_valid_o
  err_data_o* retire_ack_o tile_status_o*}]

set_input_delay -clock clk -max $link_in_max $link_inputs
set_input_delay -clock clk -min $link_in_min $link_inputs
set_output_delay -clock clk -max $link_out_max $link_outputs
set_output_delay -clock clk -min $link_out_min $link_outputs

set_input_delay -clock clk -max $tile_in_max $tile_inputs
set_input_delay -clock clk -min $tile_in_min $tile_inputs
set_output_delay -clock clk -max $tile_out_max $tile_outputs
set_output_delay -clock clk -min $tile_out_min $tile_outputs

set_input_delay -clock clk -max $tile_in_max [get_ports rst_ni]
set_input_delay -clock clk -min $tile_in_min [get_ports rst_ni]

# The reset net is unbuffered before placement, so it is not timed here
set_false_path -from [get_ports rst_ni]

# coord_i is quasi-static. The mesh ties it to constants, so it holds one value
# from power-up, through the reset and for as long as the clock runs. Its
# delays are still given so that the port is constrained, but no path from it
# is timed, because a change of coordinate never reaches a register in use.
set_input_delay -clock clk -max $tile_in_max [get_ports coord_i*]
set_input_delay -clock clk -min $tile_in_min [get_ports coord_i*]
set_false_path -from [get_ports coord_i*]

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [delete_from_list [all_inputs] [get_ports clk_i]]
set_load 2 [all_outputs]
