tdbs_pkg.sv
tdbs_fifo.sv
fakeregfile_128x64.sv
fakeregfile_64x64.sv
fakeregfile_32x46.sv
tdbs_ram_1r1w_tile.sv
tdbs_ram_1r1w.sv
tdbs_cube_rob.sv
tdbs_cube_rd.sv
tdbs_cube_fv.sv
