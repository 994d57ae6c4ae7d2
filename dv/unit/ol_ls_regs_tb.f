ol_ls_regs_tb.sv
