+incdir+.
ol_ls_core.sv
ol_ls_soc_model.sv
tb_lockstep.sv
