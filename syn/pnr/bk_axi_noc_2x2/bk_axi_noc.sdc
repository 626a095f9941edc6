# bk_axi_noc timing constraints

# Times in ps, loads in fF (ASAP7 library units)
set clock_period 2083

create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# Port delays count from the arrival of the clock at a register of this
# block's own tree, the second stage of the reset synchronizer. The tile logic
# on the far side of every port hangs on a balanced tree like this one, so its
# launch and capture follow the tree at each corner, the slow tree at the slow
# corner and the fast tree at the fast corner. Until the tree is built the
# reference register sees the ideal clock. Against the ideal clock the 100 ps
# minimum left hold at the inputs short by the whole tree, and its repair put
# about 650 ps of buffers on the AW length decode, which then missed setup.
set port_reference [get_pins {u_rst_sync.sync_q[1]*/CLK}]

# AXI, APB and tile control ports: the logic outside takes 800 ps on each
# side. Its earliest arrival at the fast corner is its register (20) and
# 80 ps for the skew between its tree and this one. Links between routers and
# the interfaces' mesh ports are inside this block and need no port budget.
set tile_in_max 800
set tile_out_max 800
set tile_in_min 100
set tile_out_min [expr {-$tile_in_min}]

set tile_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]

set_input_delay -clock clk -reference_pin $port_reference -max $tile_in_max $tile_inputs
set_input_delay -clock clk -reference_pin $port_reference -min $tile_in_min $tile_inputs
set_output_delay -clock clk -reference_pin $port_reference -max $tile_out_max [all_outputs]
set_output_delay -clock clk -reference_pin $port_reference -min $tile_out_min [all_outputs]

set_input_delay -clock clk -reference_pin $port_reference -max $tile_in_max [get_ports rst_ni]
set_input_delay -clock clk -reference_pin $port_reference -min $tile_in_min [get_ports rst_ni]

# rst_ni is asserted asynchronously and released through the reset synchronizer
set_false_path -from [get_ports rst_ni]

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [delete_from_list [all_inputs] [get_ports clk_i]]
set_load 2 [all_outputs]
