# bk_ni timing constraints

# Times in ps, loads in fF (ASAP7 library units)
set clock_period 2083

create_clock -name clk -period $clock_period [get_ports clk_i]

set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# Port delays count from the arrival of the clock at a register of this
# block's own tree, the boot flag of the request mesh. In the AXI top the
# routers and the tile logic on the other side of every port hang on the same
# balanced tree as this block, so their launch and capture follow the tree at
# each corner, the slow tree at the slow corner and the fast tree at the fast
# corner. Until the tree is built the reference register sees the ideal clock.
# Counted from the ideal clock edge, the minimum would leave hold at the
# register files short by the whole tree, and a virtual clock with one
# latency would judge the fast corner against the slow tree.
set port_reference [get_pins {req_opened_q*/CLK}]

# AXI, APB, interrupt and idle ports face the tile, whose logic takes 800 ps on
# each side. The earliest arrival at the fast corner is the far side's
# register (20) and 80 ps for the skew between trees.
set tile_in_max 800
set tile_out_max 800
set tile_in_min 100
set tile_out_min [expr {-$tile_in_min}]

# The mesh ports face the tile port of a router, whose constraints count from
# a register of its own tree too and give the same split, so that the
# sender's output delay and the receiver's input delay add up to one period.
# Router to interface: every router output leaves a register and takes 700 ps
# for clock-to-output, hold buffers and the wire. The interface keeps the
# rest (1383) for its logic, the longest of which runs from the
# error-response and ejection inputs into the reorder buffer and its time-out.
set router_launch 700
set mesh_in_max $router_launch

# Interface to router: the injection flit and the ready signals pass
# multiplexers after the interface's registers and take 1100 ps. The router
# keeps 983 for its own logic. The feed-through from req_err_valid_i to
# rsp_ej_tready_o gets the difference of the two launches (400).
set ni_launch 1100
set mesh_out_max [expr {$clock_period - $ni_launch}]

# Either side holds its outputs for 100 ps after its reference, which is the
# receiver's minimum
set mesh_in_min 100
set mesh_out_min [expr {-$mesh_in_min}]

set mesh_inputs [get_ports {req_inj_tready_i req_ej_tvalid_i req_ej_tdata_i* req_ej_tlast_i
  req_err_valid_i req_err_data_i* rsp_inj_tready_i rsp_ej_tvalid_i rsp_ej_tdata_i*
  rsp_ej_tlast_i rsp_err_valid_i rsp_err_data_i* req_status_i* rsp_status_i*}]
set mesh_outputs [get_ports {req_inj_tvalid_o req_inj_tdata_o* req_inj_tlast_o req_ej_tready_o
  req_err_ready_o rsp_inj_tvalid_o rsp_inj_tdata_o* rsp_inj_tlast_o rsp_ej_tready_o
  rsp_err_ready_o}]

set tile_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni coord_i*}]]
set tile_inputs [delete_from_list $tile_inputs $mesh_inputs]
set tile_outputs [delete_from_list [all_outputs] $mesh_outputs]

set_input_delay -clock clk -reference_pin $port_reference -max $tile_in_max $tile_inputs
set_input_delay -clock clk -reference_pin $port_reference -min $tile_in_min $tile_inputs
set_output_delay -clock clk -reference_pin $port_reference -max $tile_out_max $tile_outputs
set_output_delay -clock clk -reference_pin $port_reference -min $tile_out_min $tile_outputs

set_input_delay -clock clk -reference_pin $port_reference -max $mesh_in_max $mesh_inputs
set_input_delay -clock clk -reference_pin $port_reference -min $mesh_in_min $mesh_inputs
set_output_delay -clock clk -reference_pin $port_reference -max $mesh_out_max $mesh_outputs
set_output_delay -clock clk -reference_pin $port_reference -min $mesh_out_min $mesh_outputs

# rst_ni comes from the second register of the reset synchronizer of the AXI
# top, on the same tree as this block. Its net across the top takes up to
# 800 ps, and it arrives no earlier than any other register's output.
set_input_delay -clock clk -reference_pin $port_reference -max $tile_in_max [get_ports rst_ni]
set_input_delay -clock clk -reference_pin $port_reference -min $tile_in_min [get_ports rst_ni]

# The reset net is one unbuffered net to every clear until placement buffers
# it, so it is not timed in synthesis, floorplan and placement. The clock tree
# stage drops this exception (TIMED_RESET_PORTS in config.mk), and recovery
# and removal are timed from then on, in repair and in sign-off.
set_false_path -from [get_ports rst_ni]

# coord_i is quasi-static. The AXI top ties it to constants, so it holds one
# value from power-up on and no change of it reaches a register in use. Its
# delays are given, but no path from it is timed.
set_input_delay -clock clk -reference_pin $port_reference -max $tile_in_max [get_ports coord_i*]
set_input_delay -clock clk -reference_pin $port_reference -min $tile_in_min [get_ports coord_i*]
set_false_path -from [get_ports coord_i*]

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [delete_from_list [all_inputs] [get_ports clk_i]]
set_load 2 [all_outputs]
