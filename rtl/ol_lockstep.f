+incdir+.
ol_ls_pkg.sv
ol_rst_sync.sv
ol_ls_delay.sv
ol_ls_cmp.sv
ol_ls_ckpt.sv
ol_ls_fetch.sv
ol_ls_commit.sv
ol_ls_ctrl.sv
ol_ls_regs.sv
ol_lockstep.sv
