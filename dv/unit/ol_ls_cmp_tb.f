ol_ls_cmp_tb.sv
