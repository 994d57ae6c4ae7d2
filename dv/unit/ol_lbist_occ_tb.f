ol_lbist_occ_tb.sv
