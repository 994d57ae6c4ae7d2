+incdir+.
../../rtl/ol_lbist_table.sv
../../rtl/ol_lbist_pkg.sv
../../rtl/ol_clk_gate.sv
../../rtl/ol_clk_mux.sv
../../rtl/ol_lbist_regs.sv
../../rtl/ol_lbist_occ.sv
../../rtl/ol_lbist_decomp.sv
../../rtl/ol_lbist_compact.sv
../../rtl/ol_lbist_misr.sv
../../rtl/ol_lbist_seq.sv
../../rtl/ol_lbist.sv
../model/ol_lbist_model.c
lbist/ol_lbist_cut.c
lbist/ol_lbist_cut_model.sv
lbist/ol_lbist_soc_model.sv
ol_tb_pkg.sv
ol_tb_if.sv
ol_mem_model.sv
ol_fuse_model.sv
ol_tb_node.sv
ol_tb_lbist_node.sv
tb_chain.sv
