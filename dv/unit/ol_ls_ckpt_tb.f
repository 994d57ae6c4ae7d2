ol_ls_ckpt_tb.sv
