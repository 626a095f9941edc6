# Keep the port clock's latency on the arrival of the clock at the registers
align_virtual_clocks -follow
