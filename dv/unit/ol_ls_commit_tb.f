ol_ls_commit_tb.sv
