tdbs_pkg.sv
tdbs_ctl.sv
tdbs_ctl_regs.sv
tdbs_ctl_tbl.sv
tdbs_ctl_seq.sv
tdbs_ctl_stage.sv
tdbs_ctl_staged.sv
tdbs_ctl_recq.sv
tdbs_ctl_fv.sv
