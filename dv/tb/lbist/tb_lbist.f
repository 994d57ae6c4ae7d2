+incdir+.
ol_lbist_cut_model.sv
tb_lbist.sv
