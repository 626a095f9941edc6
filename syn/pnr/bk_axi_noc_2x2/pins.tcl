# Pin groups of the AXI top

# Keep the APB port together. Its decode runs combinationally from paddr_i to
# pready_o, pslverr_o and prdata_o, and the tile budget on both sides leaves
# it 433 ps, of which a wire across the die between scattered pins takes a
# large part.
set apb_pins {}
foreach port [get_ports {paddr_i* psel_i penable_i pwrite_i pwdata_i* pstrb_i* pprot_i*
  prdata_o* pready_o pslverr_o}] {
  lappend apb_pins [get_full_name $port]
}
set_io_pin_constraint -group -pin_names $apb_pins
puts "pins: [llength $apb_pins] APB pins kept together"
