[tasks]
ring
shadow
live
wrap
livewrap

[options]
ring: mode prove
ring: depth 4
shadow: mode prove
shadow: depth 4
live: mode bmc
live: depth 70
wrap: mode bmc
wrap: depth 60
wrap: expect fail
wrap: vcd off
livewrap: mode bmc
livewrap: depth 78

[engines]
ring: smtbmc yices
shadow: smtbmc yices
live: abc bmc3
wrap: abc bmc3
livewrap: abc bmc3

[script]
ring: read_slang -DSYNTHESIS -DFORMAL -DFV_RING -DFV_HELP -f ctl.f --top tdbs_ctl_fv --no-proc
shadow: read_slang -DSYNTHESIS -DFORMAL -DFV_SHADOW -DFV_HELP -f ctl.f --top tdbs_ctl_fv --no-proc
live: read_slang -DSYNTHESIS -DFORMAL -DFV_LIVE -f ctl.f --top tdbs_ctl_fv --no-proc -G BOUNDED=1 -G RING_ERR=0 -G SOFT=0 -G WAIT=1 -G START_GAP=8 -G LIVE_BOUND=48 -G HOST_SMALL=1
wrap: read_slang -DSYNTHESIS -DFORMAL -DFV_SLOW -DFV_WRAP -f ctl.f --top tdbs_ctl_fv --no-proc -G BOUNDED=1 -G RING_ERR=0 -G SOFT=0 -G WAIT=1 -G START_GAP=8 -G HOST_SMALL=1 -G RING_MAX=2 -G LIVE_RING=1
livewrap: read_slang -DSYNTHESIS -DFORMAL -DFV_LIVE -DFV_SLOW -f ctl.f --top tdbs_ctl_fv --no-proc -G BOUNDED=1 -G RING_ERR=0 -G SOFT=0 -G WAIT=1 -G START_GAP=8 -G LIVE_BOUND=32 -G WATCH_FROM=1 -G HOST_SMALL=1 -G RING_MAX=2 -G LIVE_RING=1
proc -norom
prep -top tdbs_ctl_fv

[files]
ctl.f
../../rtl/pkg/tdbs_pkg.sv
../../rtl/tdbs_ctl.sv
../../rtl/tdbs_ctl_regs.sv
../../rtl/tdbs_ctl_tbl.sv
../../rtl/tdbs_ctl_seq.sv
../../rtl/tdbs_ctl_stage.sv
../../rtl/tdbs_ctl_staged.sv
../../rtl/tdbs_ctl_recq.sv
tdbs_ctl_fv.sv
