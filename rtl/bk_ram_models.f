asap7/fakeregfile_32x46.sv
asap7/fakeregfile_64x64.sv
asap7/fakeregfile_128x64.sv
