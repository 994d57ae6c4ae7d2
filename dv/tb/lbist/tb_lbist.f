+incdir+.
ol_lbist_cut_model.sv
ol_lbist_soc_model.sv
ol_lbist_tester.sv
tb_lbist.sv
