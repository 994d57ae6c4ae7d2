+incdir+.
ol_tb_pkg.sv
ol_tb_if.sv
ol_mem_model.sv
ol_fuse_model.sv
ol_tb_node.sv
tb_chain.sv
