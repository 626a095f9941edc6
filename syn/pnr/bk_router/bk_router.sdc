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

# Ports toward the network interface count from the arrival of the clock at a
# register of this block's own tree, the open flag of the epoch unit, as the
# interface's ports count from one of its own. In the AXI top both blocks hang
# on one balanced tree, so the two references follow the same tree at each
# corner, and a sender's output delay and the receiver's input delay add up
# to exactly one period there. Counted from the clock port instead, the
# router's tree latency would come into the budget, at a different size per
# corner. Until the tree is built the reference sees the ideal clock.
set port_reference [get_pins {u_epoch.open_q*/CLK}]

# Router to interface: every such output leaves a register, but holding it
# for the interface's minimum takes a chain of hold buffers, about 300 ps at
# the slow corner on the ejection data. The router takes 700 ps for
# clock-to-output, those buffers and the wire. The interface keeps the rest
# (1383) for the error-response, ejection and status inputs of its reorder
# and target sides. The interface's constraints give the same split.
set router_launch 700
set ni_out_max [expr {$clock_period - $router_launch}]

# Interface to router: the interface's injection flit and ready signals pass
# multiplexers after its registers and take 1100 ps. The router keeps 983 for
# its own logic, the longest of which runs from err_ready_i and ej_tready_i to
# the enables of the ingress and ejection data registers.
set ni_launch 1100
set ni_in_max $ni_launch

# Either side holds its outputs for 100 ps after its reference (its register
# and port buffer with 80 ps for the skew between trees), which is the
# receiver's minimum.
set ni_in_min 100
set ni_out_min [expr {-$ni_in_min}]

# Harvest and retirement ports face the tile or the retirement sequencer of
# the AXI top, whose register and logic take 800 ps on each side, and whose
# register arrives as early as a neighbor's
set tile_in_max 800
set tile_out_max 800
set tile_in_min $link_in_min
set tile_out_min [expr {-$tile_in_min}]

set link_inputs [get_ports {link_in_ctl_i* link_in_data_i* credit_in_i* side_i*
  tree_down_i* tree_up_east_i* tree_up_north_i*}]
set link_outputs [get_ports {link_out_ctl_o* link_out_data_o* credit_out_o* side_o*
  tree_down_o* tree_up_o*}]

set ni_inputs [get_ports {inj_tvalid_i inj_tdata_i* inj_tlast_i ej_tready_i err_ready_i}]
set ni_outputs [get_ports {inj_tready_o ej_tvalid_o ej_tdata_o* ej_tlast_o err_valid_o
  err_data_o* tile_status_o*}]

set tile_inputs [get_ports {harvest_i retire_req_i}]
set tile_outputs [get_ports {retire_ack_o}]

set_input_delay -clock clk -max $link_in_max $link_inputs
set_input_delay -clock clk -min $link_in_min $link_inputs
set_output_delay -clock clk -max $link_out_max $link_outputs
set_output_delay -clock clk -min $link_out_min $link_outputs

set_input_delay -clock clk -reference_pin $port_reference -max $ni_in_max $ni_inputs
set_input_delay -clock clk -reference_pin $port_reference -min $ni_in_min $ni_inputs
set_output_delay -clock clk -reference_pin $port_reference -max $ni_out_max $ni_outputs
set_output_delay -clock clk -reference_pin $port_reference -min $ni_out_min $ni_outputs

set_input_delay -clock clk -max $tile_in_max $tile_inputs
set_input_delay -clock clk -min $tile_in_min $tile_inputs
set_output_delay -clock clk -max $tile_out_max $tile_outputs
set_output_delay -clock clk -min $tile_out_min $tile_outputs

# rst_ni comes from the second register of the reset synchronizer of the mesh
# or the AXI top, on the same tree as this block, so it counts from the same
# reference. Its net across the top takes up to 800 ps, and it arrives no
# earlier than any other register's output.
set_input_delay -clock clk -reference_pin $port_reference -max $tile_in_max [get_ports rst_ni]
set_input_delay -clock clk -reference_pin $port_reference -min $ni_in_min [get_ports rst_ni]

# The reset net is one unbuffered net to every clear until placement buffers
# it, so it is not timed in synthesis, floorplan and placement. The clock tree
# stage drops this exception (TIMED_RESET_PORTS in config.mk), and recovery
# and removal are timed from then on, in repair and in sign-off.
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
