+incdir+.
ol_ls_core.sv
ol_ls_soc_model.sv
tb_lockstep.sv
../../formal/ol_ls_cmp_check.sv
../../formal/ol_ls_ctrl_check.sv
../../formal/ol_ls_commit_check.sv
../../formal/ol_ls_cmp_bind.sv
../../formal/ol_ls_ctrl_bind.sv
../../formal/ol_ls_commit_bind.sv
