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
# Against the ideal clock the 100 ps minimum missed hold by 116 ps at
# register-file data pins fed straight from the ports. A virtual clock with
# one latency for both corners judged the fast corner against the slow tree,
# and outputs missed hold by up to 52 ps there.
set port_reference [get_pins {req_opened_q*/CLK}]

# Every port faces either the tile (AXI and APB) or the tile port of a mesh
# router, and each side takes 800 ps of logic. The earliest arrival at the fast
# corner is the far side's register (20) and 80 ps for the skew between trees.
set port_in_max 800
set port_out_max 800
set port_in_min 100
set port_out_min [expr {-$port_in_min}]

set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni coord_i*}]]

set_input_delay -clock clk -reference_pin $port_reference -max $port_in_max $data_inputs
set_input_delay -clock clk -reference_pin $port_reference -min $port_in_min $data_inputs
set_output_delay -clock clk -reference_pin $port_reference -max $port_out_max [all_outputs]
set_output_delay -clock clk -reference_pin $port_reference -min $port_out_min [all_outputs]

set_input_delay -clock clk -reference_pin $port_reference -max $port_in_max [get_ports rst_ni]
set_input_delay -clock clk -reference_pin $port_reference -min $port_in_min [get_ports rst_ni]

# rst_ni comes from the reset synchronizer of the AXI top, where its release is
# timed. Alone the interface has no synchronizer and an unbuffered reset net
# until placement, so no path from the port is timed here.
set_false_path -from [get_ports rst_ni]

# coord_i is quasi-static. The AXI top ties it to constants, so it holds one
# value from power-up on and no change of it reaches a register in use. Its
# delays are given, but no path from it is timed.
set_input_delay -clock clk -reference_pin $port_reference -max $port_in_max [get_ports coord_i*]
set_input_delay -clock clk -reference_pin $port_reference -min $port_in_min [get_ports coord_i*]
set_false_path -from [get_ports coord_i*]

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [delete_from_list [all_inputs] [get_ports clk_i]]
set_load 2 [all_outputs]
