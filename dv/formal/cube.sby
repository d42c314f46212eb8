[tasks]
slots
data
lanes
words

[options]
slots: mode prove
slots: depth 2
data: mode bmc
data: depth 18
lanes: mode prove
lanes: depth 2
words: mode prove
words: depth 2

[engines]
slots: smtbmc bitwuzla
data: smtbmc bitwuzla
lanes: smtbmc yices
words: smtbmc yices

[script]
slots: read_slang -DSYNTHESIS -DFORMAL -DFV_HELP -DFV_ORDER -DFV_ORDER_HELP -f cube_ctl.f --top tdbs_cube_fv --no-proc -G DATA=0
data: read_slang -DSYNTHESIS -DFORMAL -DFV_ORDER -DFV_DATA -f cube.f --top tdbs_cube_fv --no-proc -G FLUSH=0
lanes: read_slang -DSYNTHESIS -DFORMAL -DFV_HELP -DFV_HELP_ASSUMED -DFV_ORDER_HELP -DFV_LANES -f cube_ctl.f --top tdbs_cube_fv --no-proc -G DATA=0 -G FLUSH=0
words: read_slang -DSYNTHESIS -DFORMAL -DFV_HELP -DFV_HELP_ASSUMED -DFV_ORDER_HELP -DFV_LANES -DFV_LANES_ASSUMED -DFV_WORDS -f cube.f --top tdbs_cube_fv --no-proc -G FLUSH=0
proc -norom
prep -top tdbs_cube_fv
setundef -anyseq

[files]
cube.f
cube_ctl.f
tdbs_fv_regfile_stub.sv
../../rtl/pkg/tdbs_pkg.sv
../../rtl/common/tdbs_fifo.sv
../../rtl/macros/fakeregfile_128x64.sv
../../rtl/macros/fakeregfile_64x64.sv
../../rtl/macros/fakeregfile_32x46.sv
../../rtl/common/tdbs_ram_1r1w_tile.sv
../../rtl/common/tdbs_ram_1r1w.sv
../../rtl/tdbs_cube_rob.sv
../../rtl/tdbs_cube_rd.sv
tdbs_cube_fv.sv
