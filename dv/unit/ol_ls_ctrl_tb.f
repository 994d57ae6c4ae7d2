ol_ls_ctrl_tb.sv
