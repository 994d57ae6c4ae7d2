+incdir+.
ol_lbist_cut_model.sv
ol_lbist_soc_model.sv
ol_lbist_tester.sv
tb_lbist.sv
../../formal/ol_lbist_occ_check.sv
../../formal/ol_lbist_seq_check.sv
../../formal/ol_lbist_compact_check.sv
../../formal/ol_lbist_occ_bind.sv
../../formal/ol_lbist_seq_bind.sv
../../formal/ol_lbist_compact_bind.sv
